-f rtl/csw_base.f
rtl/core/csw_egress_arb.sv
rtl/core/csw_egress_buf.sv
rtl/core/csw_egress_credit.sv
rtl/core/csw_egress_gen.sv
rtl/core/csw_egress.sv
dv/unit/egress/csw_egress_tb.sv
