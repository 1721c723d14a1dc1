# Receive credits as in csw_ingress_credit.sby, at 2 VCs per class, for make
# formal-full
# pool15: 2 VCs per class, 15 credits (8 dedicated, 4 protected, 3 general), unbounded (k-induction, 1 step)
[tasks]
pool15

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ingress_credit.sv csw_ingress_credit_props.sv csw_ingress_credit_formal.sv --top csw_ingress_credit_formal -G VCS_PER_CLASS=2 -G DEPTH=15 -G PROT=4
prep -top csw_ingress_credit_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_ingress_credit.sv rtl/core/csw_ingress_credit.sv
csw_ingress_credit_props.sv dv/formal/csw_ingress_credit_props.sv
csw_ingress_credit_formal.sv dv/formal/csw_ingress_credit_formal.sv
