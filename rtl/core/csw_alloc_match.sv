// Request and grant stages of the separable allocators
//
// Every input requests one output, aged pairs first, in round-robin order.
// Every output grants one of its requesters by the level of the pair, in the
// output's order of levels and round robin within the level. Level 0 is the
// aged level.
// An input never holds two grants, so every grant is taken. An input's aged
// pointer stays on an output that refused its aged request, so the input asks
// there again while that pair stays aged.
`include "csw_assert.svh"

module csw_alloc_match #(
    parameter  int unsigned NUM_IN     = 16,
    parameter  int unsigned NUM_OUT    = 16,
    parameter  int unsigned NUM_LEVELS = 4,
    localparam int unsigned IN_W       = $clog2(NUM_IN > 1 ? NUM_IN : 2),
    localparam int unsigned OUT_W      = $clog2(NUM_OUT > 1 ? NUM_OUT : 2)
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    // One-hot level of each (input, output) pair, zero for no request
    input  logic [ NUM_IN-1:0][   NUM_OUT-1:0][NUM_LEVELS-1:0] pair_level_i,
    // Level a is granted ahead of level b at output o, from registers
    input  logic [NUM_OUT-1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0] level_over_i,
    output logic [ NUM_IN-1:0][   NUM_OUT-1:0]                 req_sel_o,
    output logic [ NUM_IN-1:0][     OUT_W-1:0]                 req_idx_o,
    output logic [NUM_OUT-1:0][    NUM_IN-1:0]                 out_gnt_o,
    output logic [NUM_OUT-1:0]                                 out_granted_o,
    output logic [ NUM_IN-1:0]                                 in_granted_o
);

  localparam int unsigned LVL_AGED = 0;

  // Request stage
  logic [NUM_IN-1:0][NUM_OUT-1:0] aged_req;
  logic [NUM_IN-1:0][NUM_OUT-1:0] all_req;
  logic [NUM_IN-1:0][NUM_OUT-1:0] aged_sel;
  logic [NUM_IN-1:0][NUM_OUT-1:0] all_sel;
  logic [NUM_IN-1:0][OUT_W-1:0] aged_idx;
  logic [NUM_IN-1:0][OUT_W-1:0] all_idx;
  logic [NUM_IN-1:0] aged_found;
  logic [NUM_IN-1:0] all_found;
  logic [NUM_IN-1:0] all_update;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        aged_req[i][o] = pair_level_i[i][o][LVL_AGED];
        all_req[i][o]  = pair_level_i[i][o] != '0;
      end
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    // Aged requests: first aged pair at or after the pointer, over twice the
    // width so that the wrap costs no ripple, as in csw_rr_arb
    logic [NUM_OUT-1:0] aged_mask_q, aged_mask_d;
    logic [2*NUM_OUT-1:0] aged_wide_req, aged_wide_gnt;
    logic [$clog2(2 * NUM_OUT)-1:0] aged_wide_idx;

    assign aged_wide_req = {aged_req[i], aged_req[i] & aged_mask_q};

    csw_prio_arb #(
        .N(2 * NUM_OUT)
    ) u_aged_pick (
        .req_i(aged_wide_req),
        .gnt_o(aged_wide_gnt),
        .idx_o(aged_wide_idx),
        .any_o(aged_found[i])
    );

    assign aged_sel[i] = aged_wide_gnt[NUM_OUT-1:0] | aged_wide_gnt[2*NUM_OUT-1:NUM_OUT];

    always_comb begin
      aged_idx[i] = '0;
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        aged_idx[i] |= aged_sel[i][o] ? OUT_W'(o) : '0;
      end
    end

    // The pointer moves to one past a granted aged request and onto a refused
    // one. Leaving it behind a refused request let another pair of the input
    // that turned aged in between take the request back, in step with the
    // output's pointer, without bound.
    always_comb begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        aged_mask_d[o] = in_granted_o[i] ? OUT_W'(o) > aged_idx[i] : OUT_W'(o) >= aged_idx[i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        aged_mask_q <= '1;
      end else if (aged_found[i]) begin
        aged_mask_q <= aged_mask_d;
      end
    end

    logic unused_aged_wide_idx;
    assign unused_aged_wide_idx = ^aged_wide_idx;

    // All requests
    csw_rr_arb #(
        .N(NUM_OUT)
    ) u_all_pick (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (all_req[i]),
        .update_i(all_update[i]),
        .gnt_o   (all_sel[i]),
        .idx_o   (all_idx[i]),
        .any_o   (all_found[i])
    );

    assign req_sel_o[i]  = aged_found[i] ? aged_sel[i] : all_sel[i];
    assign req_idx_o[i]  = aged_found[i] ? aged_idx[i] : all_idx[i];
    assign all_update[i] = in_granted_o[i] && !aged_found[i];

    logic unused_all_found;
    assign unused_all_found = all_found[i];

    `CSW_ASSERT(AgedMaskThermometer, ((aged_mask_q << 1) & ~aged_mask_q) == '0)
  end

  // Grant stage
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0][NUM_IN-1:0] level_req;
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0][NUM_IN-1:0] level_gnt;
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0][IN_W-1:0] level_idx;
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0] level_any;
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0] level_win;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        for (int unsigned i = 0; i < NUM_IN; i++) begin
          level_req[o][l][i] = req_sel_o[i][o] && pair_level_i[i][o][l];
        end
      end
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    for (genvar l = 0; l < NUM_LEVELS; l++) begin : g_level
      csw_rr_arb #(
          .N(NUM_IN)
      ) u_arb (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .req_i   (level_req[o][l]),
          .update_i(level_win[o][l]),
          .gnt_o   (level_gnt[o][l]),
          .idx_o   (level_idx[o][l]),
          .any_o   (level_any[o][l])
      );
    end

    always_comb begin
      out_gnt_o[o] = '0;
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        logic beaten;
        beaten = 1'b0;
        for (int unsigned k = 0; k < NUM_LEVELS; k++) begin
          beaten |= level_any[o][k] && level_over_i[o][k][l];
        end
        level_win[o][l] = level_any[o][l] && !beaten;
        out_gnt_o[o] |= level_win[o][l] ? level_gnt[o][l] : '0;
      end
    end

    assign out_granted_o[o] = level_any[o] != '0;

    logic unused_level_idx;
    assign unused_level_idx = ^level_idx[o];
  end

  // Grants seen from the inputs
  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      in_granted_o[i] = 1'b0;
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        in_granted_o[i] |= out_gnt_o[o][i];
      end
    end
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_IN >= 2 && NUM_OUT >= 2 && NUM_LEVELS >= 1)

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0][NUM_IN-1:0] gnt_unrequested;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        gnt_unrequested[o][i] = out_gnt_o[o][i] && !req_sel_o[i][o];
      end
    end
  end

  `CSW_ASSERT(GrantOnRequest, gnt_unrequested == '0)

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    `CSW_ASSERT(OneRequestPerInput, $onehot0(req_sel_o[i]))
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_check
    `CSW_ASSERT(OneGrantPerOutput, $onehot0(out_gnt_o[o]))
    `CSW_ASSERT(AgedLevelFirst, level_over_i[o][0][NUM_LEVELS-1:1] == '1)
  end
`endif

endmodule
