-f rtl/csw_base.f
rtl/core/csw_alloc_credit.sv
rtl/core/csw_alloc_match.sv
rtl/core/csw_alloc_reserve.sv
rtl/core/csw_alloc.sv
rtl/core/csw_xbar_reg.sv
rtl/core/csw_xbar.sv
rtl/core/csw_fab_share.sv
rtl/core/csw_fab_cap.sv
rtl/core/csw_fab_in.sv
rtl/core/csw_fab_elem.sv
rtl/core/csw_fab_first.sv
rtl/core/csw_fab.sv
dv/unit/fab/csw_fab_tb.sv
