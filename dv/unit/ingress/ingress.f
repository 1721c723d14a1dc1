-f rtl/csw_base.f
rtl/core/csw_route_table.sv
rtl/core/csw_route_compute.sv
rtl/core/csw_ingress_decode.sv
rtl/core/csw_ingress_credit.sv
rtl/core/csw_ingress_voq.sv
rtl/core/csw_order.sv
rtl/core/csw_order_queue.sv
rtl/core/csw_order_route.sv
rtl/core/csw_ingress_err.sv
rtl/core/csw_ingress_coh.sv
rtl/core/csw_ingress_rx.sv
rtl/core/csw_ingress_buf.sv
rtl/core/csw_ingress.sv
dv/unit/ingress/csw_ingress_tb.sv
