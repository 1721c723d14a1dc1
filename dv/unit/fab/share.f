-f rtl/csw_base.f
rtl/core/csw_fab_share.sv
dv/unit/fab/csw_fab_share_tb.sv
