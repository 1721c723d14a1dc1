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
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .live       (live),
    .domain_q   (domain_q),
    .dst_q      (dst_q),
    .port_q     (port_q),
    .path_q     (path_q),
    .count_q    (count_q),
    .granted_q  (granted_q),
    .depart_q   (depart_q),
    .discard_q  (discard_q),
    .inc_valid_i(inc_valid_i),
    .inc_idx_i  (inc_idx_i),
    .gnt_valid_i(gnt_valid_i),
    .gnt_idx_i  (gnt_idx_i)
);
