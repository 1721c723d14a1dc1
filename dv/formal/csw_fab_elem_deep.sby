# Fabric element, as csw_fab_elem.sby to one cycle more, for make formal-full
# mid2: middle element, 2 active inputs, 4 egress ports, bounded (BMC, 8 cycles from reset)
[tasks]
mid2

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ram_1r1w.sv rtl/csw_fab_in.sv rtl/csw_fab_cap.sv rtl/csw_alloc_credit.sv rtl/csw_alloc_match.sv rtl/csw_alloc_reserve.sv rtl/csw_alloc.sv rtl/csw_xbar_reg.sv rtl/csw_fab_elem.sv csw_fab_elem_props.sv csw_fab_elem_formal.sv --top csw_fab_elem_formal
prep -top csw_fab_elem_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_ram_1r1w.sv rtl/prim/csw_ram_1r1w.sv
rtl/csw_fab_in.sv rtl/core/csw_fab_in.sv
rtl/csw_fab_cap.sv rtl/core/csw_fab_cap.sv
rtl/csw_alloc_credit.sv rtl/core/csw_alloc_credit.sv
rtl/csw_alloc_match.sv rtl/core/csw_alloc_match.sv
rtl/csw_alloc_reserve.sv rtl/core/csw_alloc_reserve.sv
rtl/csw_alloc.sv rtl/core/csw_alloc.sv
rtl/csw_xbar_reg.sv rtl/core/csw_xbar_reg.sv
rtl/csw_fab_elem.sv rtl/core/csw_fab_elem.sv
csw_fab_elem_props.sv dv/formal/csw_fab_elem_props.sv
csw_fab_elem_formal.sv dv/formal/csw_fab_elem_formal.sv
