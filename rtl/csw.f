-f rtl/csw_base.f
rtl/core/csw_alloc_match.sv
rtl/core/csw_alloc_reserve.sv
rtl/core/csw_alloc.sv
rtl/core/csw_coh_net.sv
rtl/core/csw_snp_mcast.sv
rtl/core/csw_alloc_credit.sv
rtl/core/csw_egress.sv
rtl/core/csw_egress_arb.sv
rtl/core/csw_egress_buf.sv
rtl/core/csw_egress_credit.sv
rtl/core/csw_egress_gen.sv
rtl/core/csw_err.sv
rtl/core/csw_fab_share.sv
rtl/core/csw_fab_cap.sv
rtl/core/csw_fab_in.sv
rtl/core/csw_fab_elem.sv
rtl/core/csw_fab_first.sv
rtl/core/csw_fab.sv
rtl/core/csw_ingress.sv
rtl/core/csw_ingress_credit.sv
rtl/core/csw_ingress_decode.sv
rtl/core/csw_ingress_err.sv
rtl/core/csw_ingress_coh.sv
rtl/core/csw_ingress_rx.sv
rtl/core/csw_ingress_buf.sv
rtl/core/csw_ingress_voq.sv
rtl/core/csw_order.sv
rtl/core/csw_order_queue.sv
rtl/core/csw_order_route.sv
rtl/core/csw_regs.sv
rtl/core/csw_route_compute.sv
rtl/core/csw_route_table.sv
rtl/core/csw_xbar_reg.sv
rtl/core/csw_xbar.sv
rtl/core/csw_sf_secded_pkg.sv
rtl/core/csw_sf_secded_enc.sv
rtl/core/csw_sf_secded_dec.sv
rtl/core/csw_sf_bank.sv
rtl/core/csw_trk.sv
rtl/core/csw_trk_pend.sv
rtl/core/csw_sf_check.sv
rtl/core/csw_slice_arb.sv
rtl/core/csw_slice_decide.sv
rtl/core/csw_slice_core.sv
rtl/core/csw_slice.sv
rtl/top/csw_top.sv
rtl/top/csw_coherent.sv
rtl/top/csw_pooling.sv
