-f rtl/csw_base.f
rtl/core/csw_fab_share.sv
rtl/core/csw_fab_cap.sv
dv/unit/fab/csw_fab_cap_tb.sv
