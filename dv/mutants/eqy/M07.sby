# M07: the reset value of a queue's second-valid flag. The miter holds the
# queues and their mutated copy under the allocator's contract, and asserts
# their state as an invariant along with their outputs. prove16 is an
# unbounded proof (k-induction) at 16 ports, the coherent build's size.
# Run by prove.sh M07.
[tasks]
prove16

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -I pkg pkg/csw_pkg.sv prim/csw_prio_arb.sv gold_voq.sv gate_voq.sv M07_miter.sv --top csw_ingress_voq_miter -G NUM_PORTS=16
prep -top csw_ingress_voq_miter
opt -fast

[files]
pkg/csw_pkg.sv gold/rtl/pkg/csw_pkg.sv
pkg/csw_assert.svh gold/rtl/pkg/csw_assert.svh
prim/csw_prio_arb.sv gold/rtl/prim/csw_prio_arb.sv
gold_voq.sv gold/rtl/core/csw_ingress_voq.sv
gate_voq.sv gate/rtl/core/csw_ingress_voq.sv
M07_miter.sv M07_miter.sv
