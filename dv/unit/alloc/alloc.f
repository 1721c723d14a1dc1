+incdir+rtl/pkg
rtl/pkg/csw_pkg.sv
rtl/prim/csw_prio_arb.sv
rtl/prim/csw_rr_arb.sv
rtl/core/csw_alloc_credit.sv
rtl/core/csw_alloc_match.sv
rtl/core/csw_alloc.sv
dv/unit/alloc/csw_alloc_tb.sv
