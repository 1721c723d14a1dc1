# M30: the reset value of a first-stage route register. The miter holds the
# first stage once, beside the mutated copy's route registers, under the
# ingress's contract, and asserts that the crossbar selects they give agree.
# prove16 is an unbounded proof (k-induction) at 16 ports, one VC per class
# and 4-bit flits, with the shipped 64-flit middle buffers and queue caps.
# Run by prove.sh M30.
[tasks]
prove16

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS --unroll-limit=100000 -I pkg pkg/csw_pkg.sv prim/csw_prio_arb.sv prim/csw_rr_arb.sv csw_alloc_credit.sv csw_alloc_match.sv csw_alloc_reserve.sv csw_xbar_reg.sv csw_fab_share.sv csw_fab_cap.sv gold_first.sv M30_miter.sv --top csw_fab_first_miter -G NUM_PORTS=16 -G VCS_PER_CLASS=1 -G FLIT_W=4
prep -top csw_fab_first_miter
setundef -zero -init
opt -fast

[files]
pkg/csw_pkg.sv gold/rtl/pkg/csw_pkg.sv
pkg/csw_assert.svh gold/rtl/pkg/csw_assert.svh
prim/csw_prio_arb.sv gold/rtl/prim/csw_prio_arb.sv
prim/csw_rr_arb.sv gold/rtl/prim/csw_rr_arb.sv
csw_alloc_credit.sv gold/rtl/core/csw_alloc_credit.sv
csw_alloc_match.sv gold/rtl/core/csw_alloc_match.sv
csw_alloc_reserve.sv gold/rtl/core/csw_alloc_reserve.sv
csw_xbar_reg.sv gold/rtl/core/csw_xbar_reg.sv
csw_fab_share.sv gold/rtl/core/csw_fab_share.sv
csw_fab_cap.sv gold/rtl/core/csw_fab_cap.sv
gold_first.sv gold/rtl/core/csw_fab_first.sv
M30_miter.sv M30_miter.sv
