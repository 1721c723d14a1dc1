// Request and grant stages of the separable allocators
//
// Every input requests one output, aged pairs first, in round-robin order.
// Every output grants one of its requesters by the level of the pair, highest
// level first and round robin within the level. Level 0 is the aged level.
// An input never holds two grants, so every grant is taken, and a pointer
// moves only in a cycle in which its request or grant is taken.
`include "csw_assert.svh"

module csw_alloc_match #(
    parameter  int unsigned NUM_IN     = 16,
    parameter  int unsigned NUM_OUT    = 16,
    parameter  int unsigned NUM_LEVELS = 4,
    localparam int unsigned IN_W       = $clog2(NUM_IN > 1 ? NUM_IN : 2),
    localparam int unsigned OUT_W      = $clog2(NUM_OUT > 1 ? NUM_OUT : 2)
) (
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    // One-hot level of each (input, output) pair, zero for no request
    input  logic [ NUM_IN-1:0][NUM_OUT-1:0][NUM_LEVELS-1:0] pair_level_i,
    output logic [ NUM_IN-1:0][NUM_OUT-1:0]                 req_sel_o,
    output logic [ NUM_IN-1:0][  OUT_W-1:0]                 req_idx_o,
    output logic [NUM_OUT-1:0][ NUM_IN-1:0]                 out_gnt_o,
    output logic [NUM_OUT-1:0]                              out_granted_o,
    output logic [ NUM_IN-1:0]                              in_granted_o
);

  // Input request levels, highest first
  localparam int unsigned NUM_REQ_LEVELS = 2;
  localparam int unsigned REQ_AGED = 0;
  localparam int unsigned REQ_ANY = 1;
  localparam int unsigned LVL_AGED = 0;

  // Request stage
  logic [NUM_IN-1:0][NUM_REQ_LEVELS-1:0][NUM_OUT-1:0] req_level_req;
  logic [NUM_IN-1:0][NUM_REQ_LEVELS-1:0][NUM_OUT-1:0] req_level_sel;
  logic [NUM_IN-1:0][NUM_REQ_LEVELS-1:0][OUT_W-1:0] req_level_idx;
  logic [NUM_IN-1:0][NUM_REQ_LEVELS-1:0] req_level_any;
  logic [NUM_IN-1:0][NUM_REQ_LEVELS-1:0] req_level_update;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        req_level_req[i][REQ_AGED][o] = pair_level_i[i][o][LVL_AGED];
        req_level_req[i][REQ_ANY][o]  = pair_level_i[i][o] != '0;
      end
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    for (genvar l = 0; l < NUM_REQ_LEVELS; l++) begin : g_level
      csw_rr_arb #(
          .N(NUM_OUT)
      ) u_arb (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .req_i   (req_level_req[i][l]),
          .update_i(req_level_update[i][l]),
          .gnt_o   (req_level_sel[i][l]),
          .idx_o   (req_level_idx[i][l]),
          .any_o   (req_level_any[i][l])
      );
    end

    assign req_sel_o[i] = req_level_any[i][REQ_AGED] ? req_level_sel[i][REQ_AGED] :
                          req_level_sel[i][REQ_ANY];
    assign req_idx_o[i] = req_level_any[i][REQ_AGED] ? req_level_idx[i][REQ_AGED] :
                          req_level_idx[i][REQ_ANY];
    assign req_level_update[i][REQ_AGED] = in_granted_o[i] && req_level_any[i][REQ_AGED];
    assign req_level_update[i][REQ_ANY] = in_granted_o[i] && !req_level_any[i][REQ_AGED];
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
      logic found;
      found = 1'b0;
      out_gnt_o[o] = '0;
      for (int unsigned l = 0; l < NUM_LEVELS; l++) begin
        level_win[o][l] = level_any[o][l] && !found;
        if (level_win[o][l]) begin
          out_gnt_o[o] = level_gnt[o][l];
        end
        found |= level_any[o][l];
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
  end
`endif

endmodule
