# A held request is granted before N accepted grants go to others
# n4: 4 requesters, unbounded (PDR)
# n5: 5 requesters, unbounded (PDR)
[tasks]
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n4: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv csw_rr_arb_props.sv csw_rr_arb_formal.sv --top csw_rr_arb_formal -G N=4
n5: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv csw_rr_arb_props.sv csw_rr_arb_formal.sv --top csw_rr_arb_formal -G N=5
prep -top csw_rr_arb_formal

[files]
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
csw_rr_arb_props.sv dv/formal/csw_rr_arb_props.sv
csw_rr_arb_formal.sv dv/formal/csw_rr_arb_formal.sv
