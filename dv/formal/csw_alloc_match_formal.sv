// Proof wrapper of csw_alloc_match: free one-hot pair levels and a free
// order of the levels above level 0 at each output, reset in the first cycle
// and whenever the inputs ask for it
//
// With HOLD_AGED set, a pair at the aged level stays there until it is
// granted, as an aged head of the ingress does while it stays eligible.
module csw_alloc_match_formal #(
    parameter int unsigned NUM_IN = 3,
    parameter int unsigned NUM_OUT = 3,
    parameter bit HOLD_AGED = 1'b1,
    localparam int unsigned NUM_LEVELS = 4,
    localparam int unsigned OUT_W = $clog2(NUM_OUT)
) (
    input logic                                               clk_i,
    input logic                                               reset_i,
    input logic [ NUM_IN-1:0][   NUM_OUT-1:0][NUM_LEVELS-1:0] level_i,
    input logic [NUM_OUT-1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0] over_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // The lowest set bit of each pair, so a pair has one level or none
  logic [NUM_IN-1:0][NUM_OUT-1:0][NUM_LEVELS-1:0] pair_level;
  logic [NUM_IN-1:0][NUM_OUT-1:0] aged_waits_q;
  logic [NUM_OUT-1:0][NUM_IN-1:0] out_gnt;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        pair_level[i][o] = level_i[i][o] & (~level_i[i][o] + 1'b1);
        if (HOLD_AGED && aged_waits_q[i][o]) begin
          pair_level[i][o] = NUM_LEVELS'(1);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      aged_waits_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        for (int unsigned o = 0; o < NUM_OUT; o++) begin
          aged_waits_q[i][o] <= pair_level[i][o][0] && !out_gnt[o][i];
        end
      end
    end
  end

  // Level 0 goes first, and of two other levels exactly one goes ahead of
  // the other, as the allocator's class order gives
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0] level_over;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      level_over[o] = '0;
      for (int unsigned a = 1; a < NUM_LEVELS; a++) begin
        level_over[o][0][a] = 1'b1;
        for (int unsigned b = a + 1; b < NUM_LEVELS; b++) begin
          level_over[o][a][b] = over_i[o][a][b];
          level_over[o][b][a] = !over_i[o][a][b];
        end
      end
    end
  end

  logic [ NUM_IN-1:0][NUM_OUT-1:0] req_sel;
  logic [ NUM_IN-1:0][  OUT_W-1:0] req_idx;
  logic [NUM_OUT-1:0]              out_granted;
  logic [ NUM_IN-1:0]              in_granted;

  csw_alloc_match #(
      .NUM_IN    (NUM_IN),
      .NUM_OUT   (NUM_OUT),
      .NUM_LEVELS(NUM_LEVELS)
  ) u_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .pair_level_i (pair_level),
      .level_over_i (level_over),
      .req_sel_o    (req_sel),
      .req_idx_o    (req_idx),
      .out_gnt_o    (out_gnt),
      .out_granted_o(out_granted),
      .in_granted_o (in_granted)
  );

  csw_alloc_match_props #(
      .NUM_IN    (NUM_IN),
      .NUM_OUT   (NUM_OUT),
      .NUM_LEVELS(NUM_LEVELS)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .pair_level_i(pair_level),
      .req_sel_o   (req_sel),
      .out_gnt_o   (out_gnt),
      .in_granted_o(in_granted)
  );

  logic unused;
  assign unused = ^{req_idx, out_granted};

endmodule
