# Fabric element: the messages of one (input, class, destination port) leave
# in arrival order, each once, whole and in flit order on one output link,
# and none is left inside when the element shows empty; every output link
# carries whole messages with the class, VC, source and destination of their
# header
# mid2: middle element, 2 active inputs, 4 egress ports, bounded (BMC, 7 cycles from reset)
# It runs the middle element of the 16-port fabric with inputs 0 and 4 built
# and active, egress ports 0, 1, 8 and 9, 1 VC per class, 6-flit input
# buffers, 12-flit downstream buffers and 128-bit flits. The same proof to 8
# cycles is csw_fab_elem_deep.sby, in make formal-full.
[tasks]
mid2

[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ram_1r1w.sv rtl/csw_fab_in.sv rtl/csw_fab_share.sv rtl/csw_fab_cap.sv rtl/csw_alloc_credit.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc.sv rtl/csw_xbar_reg.sv rtl/csw_fab_elem.sv csw_fab_elem_props.sv csw_fab_elem_formal.sv --top csw_fab_elem_formal
prep -top csw_fab_elem_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_fab_in.sv rtl/core/csw_fab_in.sv
rtl/csw_fab_share.sv rtl/core/csw_fab_share.sv
rtl/csw_fab_cap.sv rtl/core/csw_fab_cap.sv
rtl/csw_alloc_credit.sv rtl/core/csw_alloc_credit.sv
rtl/csw_alloc_match.sv rtl/core/csw_alloc_match.sv
rtl/csw_alloc_reserve.sv rtl/core/csw_alloc_reserve.sv
rtl/csw_alloc.sv rtl/core/csw_alloc.sv
rtl/csw_xbar_reg.sv rtl/core/csw_xbar_reg.sv
rtl/csw_fab_elem.sv rtl/core/csw_fab_elem.sv
csw_fab_elem_props.sv dv/formal/csw_fab_elem_props.sv
csw_fab_elem_formal.sv dv/formal/csw_fab_elem_formal.sv
