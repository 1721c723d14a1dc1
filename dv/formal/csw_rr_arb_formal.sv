// Proof wrapper of csw_rr_arb: free requests and updates, reset in the first
// cycle and whenever the inputs ask for it
module csw_rr_arb_formal #(
    parameter int unsigned N = 4
) (
    input logic         clk_i,
    input logic         reset_i,
    input logic [N-1:0] req_i,
    input logic         update_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  logic [N-1:0] gnt;
  logic [$clog2(N > 1 ? N : 2)-1:0] idx;
  logic any;

  csw_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (req_i),
      .update_i(update_i),
      .gnt_o   (gnt),
      .idx_o   (idx),
      .any_o   (any)
  );

  csw_rr_arb_props #(
      .N(N)
  ) u_props (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (req_i),
      .update_i(update_i),
      .gnt_o   (gnt),
      .any_o   (any)
  );

  // With every grant accepted, a held request is granted within N cycles
  logic [N-1:0][$clog2(N + 1)-1:0] cycles_q;

  for (genvar i = 0; i < N; i++) begin : g_cycles
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        cycles_q[i] <= '0;
      end else if (!req_i[i] || gnt[i] || !update_i) begin
        cycles_q[i] <= '0;
      end else if (cycles_q[i] != N) begin
        cycles_q[i] <= cycles_q[i] + 1'b1;
      end
    end

    GrantedWithinN :
    assert property (@(posedge clk_i) disable iff (!rst_n) cycles_q[i] < N);
  end

  logic unused_idx;
  assign unused_idx = ^idx;

endmodule
