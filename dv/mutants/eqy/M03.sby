# M03: the reset value of a free slot's source field. The miter holds the
# buffer and its mutated copy under the egress's contract. prove2 is an
# unbounded proof (PDR) at 2 slots and 2 VCs; bmc64 checks the shipped 64
# slots to a depth of 8 cycles after reset. Run by prove.sh M03.
[tasks]
prove2
bmc64

[options]
prove2: mode prove
bmc64: mode bmc
bmc64: depth 8

[engines]
prove2: abc pdr
bmc64: abc bmc3

[script]
prove2: read_slang -D SYNTHESIS -I pkg pkg/csw_pkg.sv prim/csw_prio_arb.sv prim/csw_ram_1r1w.sv gold_buf.sv gate_buf.sv M03_miter.sv --top csw_egress_buf_miter -G SLOTS=2
bmc64: read_slang -D SYNTHESIS -I pkg pkg/csw_pkg.sv prim/csw_prio_arb.sv prim/csw_ram_1r1w.sv gold_buf.sv gate_buf.sv M03_miter.sv --top csw_egress_buf_miter -G SLOTS=64
prep -top csw_egress_buf_miter
memory_map
opt -fast

[files]
pkg/csw_pkg.sv gold/rtl/pkg/csw_pkg.sv
pkg/csw_assert.svh gold/rtl/pkg/csw_assert.svh
prim/csw_prio_arb.sv gold/rtl/prim/csw_prio_arb.sv
prim/csw_ram_1r1w.sv gold/rtl/prim/csw_ram_1r1w.sv
gold_buf.sv gold/rtl/core/csw_egress_buf.sv
gate_buf.sv gate/rtl/core/csw_egress_buf.sv
M03_miter.sv M03_miter.sv
