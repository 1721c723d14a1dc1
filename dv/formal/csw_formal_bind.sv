// The proofs' checks, bound into every instance in the simulator

bind csw_fifo csw_fifo_props #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_fifo_props (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .watch_i(1'b0),
    .valid_i(valid_i),
    .ready_o(ready_o),
    .data_i (data_i),
    .valid_o(valid_o),
    .ready_i(ready_i),
    .data_o (data_o),
    .count_o(count_o)
);

bind csw_rr_arb csw_rr_arb_props #(
    .N(N)
) u_rr_arb_props (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .req_i   (req_i),
    .update_i(update_i),
    .gnt_o   (gnt_o),
    .any_o   (any_o)
);

bind csw_order csw_order_props #(
    .COUNT_W(COUNT_W)
) u_order_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .live         (live),
    .domain_q     (domain_q),
    .dst_q        (dst_q),
    .port_q       (port_q),
    .path_q       (path_q),
    .count_q      (count_q),
    .granted_q    (granted_q),
    .pinned_next_o(pinned_next_o),
    .path_next_o  (path_next_o),
    .depart_q     (depart_q),
    .discard_q    (discard_q),
    .inc_valid_i  (inc_valid_i),
    .inc_idx_i    (inc_idx_i),
    .gnt_valid_i  (gnt_valid_i),
    .gnt_idx_i    (gnt_idx_i)
);

bind csw_egress_buf csw_egress_buf_props #(
    .NUM_VCS(NUM_VCS),
    .FLIT_W (FLIT_W),
    .SLOTS  (SLOTS)
) u_egress_buf_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .watch_i     (1'b0),
    .write_i     (write_i),
    .write_data_i(write_data_i),
    .write_len_i (write_len_i),
    .write_src_i (write_src_i),
    .push_i      (push_i),
    .pop_i       (pop_i),
    .pop_read_i  (pop_read_i),
    .read_data_o (read_data_o),
    .read_src_o  (read_src_o),
    .nonempty_o  (nonempty_o),
    .head_len_o  (head_len_o)
);

bind csw_trk csw_trk_props #(
    .ENTRIES(ENTRIES)
) u_trk_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .valid_q      (valid_q),
    .entry_q      (entry_q),
    .alloc_i      (alloc_i),
    .alloc_entry_i(alloc_entry_i),
    .free_idx_o   (free_idx_o),
    .upd_i        (upd_i),
    .upd_idx_i    (upd_idx_i),
    .upd_entry_i  (upd_entry_i),
    .close_i      (close_i),
    .expired_q    (expired_q),
    .timeout_i    (timeout_i),
    .tmo_valid_o  (tmo_valid_o),
    .tmo_take_i   (tmo_take_i)
);

bind csw_alloc csw_alloc_props #(
    .NUM_IN       (NUM_IN),
    .NUM_OUT      (NUM_OUT),
    .VCS_PER_CLASS(VCS_PER_CLASS)
) u_alloc_props (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .req_i (head),
    .gnt_o (gnt)
);

bind csw_alloc csw_alloc_turn_props #(
    .NUM_IN (NUM_IN),
    .NUM_OUT(NUM_OUT)
) u_alloc_turn_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .out_gnt_i  (out_gnt),
    .fits_aged_i(fits_aged),
    .pair_cls_i (pair_cls)
);

bind csw_alloc csw_alloc_reserve_props #(
    .NUM_IN (NUM_IN),
    .NUM_OUT(NUM_OUT)
) u_alloc_reserve_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .gnt_o      (gnt),
    .aged_head_i(aged_head),
    .aged_room_i(aged_room),
    .out_busy_i (out_busy_q)
);

bind csw_alloc_match csw_alloc_match_props #(
    .NUM_IN    (NUM_IN),
    .NUM_OUT   (NUM_OUT),
    .NUM_LEVELS(NUM_LEVELS)
) u_alloc_match_props (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .pair_level_i(pair_level_i),
    .req_sel_o   (req_sel_o),
    .out_gnt_o   (out_gnt_o),
    .in_granted_o(in_granted_o)
);

bind csw_ingress_credit csw_ingress_credit_props #(
    .VCS_PER_CLASS(VCS_PER_CLASS),
    .DEPTH        (DEPTH),
    .PROT         (PROT)
) u_ingress_credit_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .link_up_i     (link_up_i),
    .flit_valid_i  (flit_valid_i),
    .flit_vc_i     (flit_vc_i),
    .flit_cls_i    (flit_cls_i),
    .flit_pool_i   (flit_pool_i),
    .credit_ok_o   (credit_ok_o),
    .free_inc_i    (free_inc_i),
    .rx_crd_valid_o(rx_crd_valid_o),
    .rx_crd_o      (rx_crd_o)
);

bind csw_snp_mcast csw_snp_mcast_props #(
    .NUM_PORTS (NUM_PORTS),
    .NUM_AGENTS(NUM_AGENTS),
    .ENTRIES   (ENTRIES)
) u_snp_mcast_props (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .load_q       (load_q),
    .cancel_q     (cancel_q),
    .agent_q      (agent_q),
    .pick         (pick),
    .agent_gnt    (agent_gnt),
    .pick_entry   (pick_entry),
    .pick_port    (pick_port),
    .room         (room),
    .pending_q    (pending_q),
    .slot_valid_q (slot_valid_q),
    .slot_cancel_q(slot_cancel_q),
    .slot_entry_q (slot_entry_q),
    .copy_valid_o (copy_valid_o)
);

bind csw_fab_in csw_fab_in_props #(
    .FLIT_W (FLIT_W),
    .DEPTH  (DEPTH),
    .NUM_OUT(NUM_OUT)
) u_fab_in_props (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .watch_i  (1'b0),
    .in_meta_i(in_meta_i),
    .in_data_i(in_data_i),
    .in_tag_i (in_tag_i),
    .req_o    (req_o),
    .arrival_o(arrival_o),
    .gnt_i    (gnt_i),
    .cross_i  (cross_i),
    .rd_meta_o(rd_meta_o),
    .rd_data_o(rd_data_o),
    .rd_out_o (rd_out_o)
);

bind csw_ingress_buf csw_ingress_buf_props #(
    .VCS_PER_CLASS(VCS_PER_CLASS)
) u_ingress_buf_props (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .link_up_i       (link_up_i),
    .rx_vc_i         (rx_vc_i),
    .store_i         (store_i),
    .drop_credit_i   (drop_credit_i),
    .alloc_slot_o    (alloc_slot_o),
    .err_free_valid_i(err_free_valid_i),
    .err_free_slot_i (err_free_slot_i),
    .coh_free_valid_i(coh_free_valid_i),
    .coh_free_slot_i (coh_free_slot_i),
    .coh_drop_valid_i(coh_drop_valid_i),
    .coh_drop_slot_i (coh_drop_slot_i),
    .free_inc_o      (free_inc_o),
    .rd_valid_q      (rd_valid_q),
    .rd_slot_q       (rd_slot_q),
    .fast            (fast),
    .pf_slot_i       (pf_slot_i),
    .free_q          (free_q),
    .open_q          (open_q)
);

bind csw_fab_elem csw_fab_elem_props #(
    .FLIT_W   (FLIT_W),
    .BUF_DEPTH(BUF_DEPTH)
) u_fab_elem_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .in_meta_i (in_meta_i),
    .in_data_i (in_data_i),
    .in_tag_i  (in_tag_i),
    .out_meta_o(out_meta_o),
    .out_data_o(out_data_o),
    .buf_crd_i (buf_crd_i),
    .empty_o   (empty_o)
);

bind csw_fab_first csw_fab_first_props #(
    .NUM_MIDDLE(NUM_MIDDLE)
) u_fab_first_props (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fence_i   (fence_i),
    .gnt_o     (gnt_o),
    .out_meta_o(out_meta_o)
);

bind csw_fab_first csw_alloc_turn_props #(
    .NUM_IN (NUM_IN),
    .NUM_OUT(NUM_PATHS)
) u_fab_first_turn_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .out_gnt_i  (out_gnt),
    .fits_aged_i(pair_aged_cls),
    .pair_cls_i (pair_cls)
);

bind csw_fab_first csw_fab_first_wait_props u_fab_first_wait_props (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .out_gnt_i  (out_gnt),
    .aged_head_i(aged_head),
    .aged_room_i(aged_room),
    .out_busy_i (out_busy_q)
);

bind csw_ingress csw_ingress_err_props u_ingress_err_props (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .store_i        (store),
    .store_head_i   (store_head),
    .store_slot_i   (alloc_slot),
    .rx_job_valid_i (u_err.rx_job_valid_i),
    .rx_job_slot_i  (u_err.rx_job_slot_i),
    .tmo_job_valid_i(u_err.tmo_job_valid_i),
    .tmo_job_slot_i (u_err.tmo_job_slot_i),
    .msg_next_i     (u_err.msg_next_i),
    .list_pop_i     (u_err.list_pop),
    .list_head_i    (u_err.list_head_q),
    .list_tail_i    (u_err.list_tail_q)
);
