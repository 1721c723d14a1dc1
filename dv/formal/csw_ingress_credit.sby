# Receive credits: a flit is accepted only on a credit the partner holds, no
# pool passes its size, and credits held plus flits inside never pass the
# buffer
# vcs1: 1 VC per class (4 VCs, 32 protected and 28 general credits), bounded (BMC, 12 cycles from reset)
# pool12: 1 VC per class, 12 credits (4 dedicated, 4 protected, 4 general), unbounded (k-induction, 1 step)
# The same checks at 2 VCs per class are csw_ingress_credit_vcs2.sby, in make formal-full.
[tasks]
vcs1
pool12

[options]
vcs1: mode bmc
vcs1: depth 12
pool12: mode prove
pool12: depth 1

[engines]
vcs1: abc bmc3
pool12: smtbmc yices

[script]
vcs1: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ingress_credit.sv csw_ingress_credit_props.sv csw_ingress_credit_formal.sv --top csw_ingress_credit_formal -G VCS_PER_CLASS=1
pool12: read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ingress_credit.sv csw_ingress_credit_props.sv csw_ingress_credit_formal.sv --top csw_ingress_credit_formal -G VCS_PER_CLASS=1 -G DEPTH=12 -G PROT=4
prep -top csw_ingress_credit_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_ingress_credit.sv rtl/core/csw_ingress_credit.sv
csw_ingress_credit_props.sv dv/formal/csw_ingress_credit_props.sv
csw_ingress_credit_formal.sv dv/formal/csw_ingress_credit_formal.sv
