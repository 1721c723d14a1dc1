-f rtl/csw_base.f
rtl/core/csw_alloc_credit.sv
dv/unit/alloc/csw_alloc_credit_tb.sv
