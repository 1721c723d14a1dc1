-f rtl/csw.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/csw_clk_if.sv
dv/tb/csw_tb_pkg.sv
dv/tb/csw_fab_mon.sv
dv/tb/csw_fab_flit_mon.sv
dv/tb/csw_tb_sf_probe.sv
dv/tb/csw_tb_sf_pass_probe.sv
dv/tb/csw_tb.sv
dv/formal/csw_fifo_props.sv
dv/formal/csw_rr_arb_props.sv
dv/formal/csw_order_props.sv
dv/formal/csw_egress_buf_props.sv
dv/formal/csw_trk_props.sv
dv/formal/csw_alloc_props.sv
dv/formal/csw_alloc_turn_props.sv
dv/formal/csw_alloc_reserve_props.sv
dv/formal/csw_alloc_match_props.sv
dv/formal/csw_ingress_credit_props.sv
dv/formal/csw_snp_mcast_props.sv
dv/formal/csw_fab_in_props.sv
dv/formal/csw_ingress_buf_props.sv
dv/formal/csw_fab_elem_props.sv
dv/formal/csw_fab_first_props.sv
dv/formal/csw_fab_first_wait_props.sv
dv/formal/csw_ingress_err_props.sv
dv/formal/csw_formal_bind.sv
