# Fabric first stage: no grant onto a path into a middle element whose fence
# was set in the previous cycle, and no new header on such a path from the
# third cycle of the fence
# fence16: 16-port stage, 1 VC per class, 16-flit middle buffers, unbounded (k-induction)
# It runs the first stage of the 16-port fabric, with 1-bit flits, queue
# caps of 5 and 8 flits and a path threshold of 4 free flits.
[tasks]
fence16

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS --unroll-limit=100000 -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_alloc_credit.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_xbar_reg.sv rtl/csw_fab_share.sv rtl/csw_fab_cap.sv rtl/csw_fab_first.sv csw_fab_first_props.sv csw_fab_first_formal.sv --top csw_fab_first_formal
prep -top csw_fab_first_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_alloc_credit.sv rtl/core/csw_alloc_credit.sv
rtl/csw_alloc_match.sv rtl/core/csw_alloc_match.sv
rtl/csw_alloc_reserve.sv rtl/core/csw_alloc_reserve.sv
rtl/csw_xbar_reg.sv rtl/core/csw_xbar_reg.sv
rtl/csw_fab_share.sv rtl/core/csw_fab_share.sv
rtl/csw_fab_cap.sv rtl/core/csw_fab_cap.sv
rtl/csw_fab_first.sv rtl/core/csw_fab_first.sv
csw_fab_first_props.sv dv/formal/csw_fab_first_props.sv
csw_fab_first_formal.sv dv/formal/csw_fab_first_formal.sv
