// Waiting bound of an aged (input, path) pair in a first fabric stage
//
// A pair holds an aged head, pinned to the path or unpinned, and one of its
// aged heads has room on the path whenever the path is free. Such a pair is
// granted within WAIT_BOUND cycles, whatever the other pairs do. The count
// starts again when the pair is granted, holds no aged head, or lacks room
// while its path is free. The terms are the stage's own, so the bind reads
// them from inside it.
module csw_fab_first_wait_props
  import csw_pkg::*;
#(
    localparam int unsigned NUM_IN     = 8,
    localparam int unsigned WAIT_BOUND = NUM_PATHS * (MAX_MSG_FLITS + 1) * (NUM_IN + 1),
    localparam int unsigned WAIT_W     = $clog2(WAIT_BOUND + 1)
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [NUM_PATHS-1:0][   NUM_IN-1:0] out_gnt_i,
    input logic [   NUM_IN-1:0][NUM_PATHS-1:0] aged_head_i,
    input logic [   NUM_IN-1:0][NUM_PATHS-1:0] aged_room_i,
    input logic [NUM_PATHS-1:0]                out_busy_i
);

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    for (genvar o = 0; o < NUM_PATHS; o++) begin : g_pair
      logic counts;
      logic [WAIT_W-1:0] waited_q;

      assign counts = aged_head_i[i][o] && (aged_room_i[i][o] || out_busy_i[o]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waited_q <= '0;
        end else if (!counts || out_gnt_i[o][i]) begin
          waited_q <= '0;
        end else if (waited_q != WAIT_W'(WAIT_BOUND)) begin
          waited_q <= waited_q + 1'b1;
        end
      end

      AgedPairGrantedInBound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q < WAIT_W'(WAIT_BOUND));
    end
  end

endmodule
