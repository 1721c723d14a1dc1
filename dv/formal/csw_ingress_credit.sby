# Receive credits: a flit is accepted only on a credit the partner holds, no
# pool passes its size, and credits held plus flits inside never pass the
# 64-slot buffer
# vcs1: 1 VC per class (4 VCs, 32 protected and 28 general credits), bounded (BMC, 12 cycles from reset)
[tasks]
vcs1

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D SYNTHESIS -I rtl rtl/csw_pkg.sv rtl/csw_prio_arb.sv rtl/csw_rr_arb.sv rtl/csw_ingress_credit.sv csw_ingress_credit_props.sv csw_ingress_credit_formal.sv --top csw_ingress_credit_formal -G VCS_PER_CLASS=1
prep -top csw_ingress_credit_formal

[files]
rtl/csw_pkg.sv rtl/pkg/csw_pkg.sv
rtl/csw_assert.svh rtl/pkg/csw_assert.svh
rtl/csw_prio_arb.sv rtl/prim/csw_prio_arb.sv
rtl/csw_rr_arb.sv rtl/prim/csw_rr_arb.sv
rtl/csw_ingress_credit.sv rtl/core/csw_ingress_credit.sv
csw_ingress_credit_props.sv dv/formal/csw_ingress_credit_props.sv
csw_ingress_credit_formal.sv dv/formal/csw_ingress_credit_formal.sv
