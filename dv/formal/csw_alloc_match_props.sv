// Checks of the allocator's request and grant stages that the proofs and the
// simulator share
//
// Every output is granted to at most one input and every input to at most one
// output, only where it requested. A pair that stays at the aged level (level
// 0) is granted within WAIT_BOUND cycles, whatever the other pairs do.
module csw_alloc_match_props #(
    parameter  int unsigned NUM_IN     = 16,
    parameter  int unsigned NUM_OUT    = 16,
    parameter  int unsigned NUM_LEVELS = 4,
    localparam int unsigned WAIT_BOUND = NUM_OUT * NUM_IN,
    localparam int unsigned WAIT_W     = $clog2(WAIT_BOUND + 1)
) (
    input logic                                            clk_i,
    input logic                                            rst_ni,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0][NUM_LEVELS-1:0] pair_level_i,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0]                 req_sel_o,
    input logic [NUM_OUT-1:0][ NUM_IN-1:0]                 out_gnt_o,
    input logic [ NUM_IN-1:0]                              in_granted_o
);

  // Grants seen per input
  logic [NUM_IN-1:0][NUM_OUT-1:0] in_gnt;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        in_gnt[i][o] = out_gnt_o[o][i];
      end
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    OneInputPerOutput :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (out_gnt_o[o] & (out_gnt_o[o] - 1'b1)) == '0);
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    OneOutputPerInput :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (in_gnt[i] & (in_gnt[i] - 1'b1)) == '0);
    GrantWhereRequested :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (in_gnt[i] & ~req_sel_o[i]) == '0);
    InputGrantSeen :
    assert property (@(posedge clk_i) disable iff (!rst_ni) in_granted_o[i] == (in_gnt[i] != '0));

    for (genvar o = 0; o < NUM_OUT; o++) begin : g_pair
      logic aged;
      logic granted;

      assign aged    = pair_level_i[i][o][0];
      assign granted = out_gnt_o[o][i];

      // Cycles the pair has waited at the aged level without a grant
      logic [WAIT_W-1:0] waited_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waited_q <= '0;
        end else if (!aged || granted) begin
          waited_q <= '0;
        end else if (waited_q != WAIT_W'(WAIT_BOUND)) begin
          waited_q <= waited_q + 1'b1;
        end
      end

      AgedGrantedInBound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q < WAIT_W'(WAIT_BOUND));
    end
  end

endmodule
