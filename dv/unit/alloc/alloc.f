-f rtl/csw_base.f
rtl/core/csw_alloc_credit.sv
rtl/core/csw_alloc_match.sv
rtl/core/csw_alloc_reserve.sv
rtl/core/csw_alloc.sv
dv/unit/alloc/csw_alloc_tb.sv
