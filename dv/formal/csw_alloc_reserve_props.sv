// Waiting bound of an aged pair under reservations
//
// A pair that holds an aged head, and has room for it in every cycle in which
// its output is free, is granted within WAIT_BOUND cycles whatever the other
// pairs do. The count starts again when the pair is granted, has no aged
// head, or lacks room while its output is free. The busy and room terms are
// the allocator's own, so the wrapper reads them from inside it.
module csw_alloc_reserve_props
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_IN     = 3,
    parameter  int unsigned NUM_OUT    = 3,
    localparam int unsigned WAIT_BOUND = NUM_OUT * MAX_MSG_FLITS * (NUM_IN + 1),
    localparam int unsigned WAIT_W     = $clog2(WAIT_BOUND + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input alloc_gnt_t                            gnt_o      [NUM_IN],
    input logic       [ NUM_IN-1:0][NUM_OUT-1:0] aged_head_i,
    input logic       [ NUM_IN-1:0][NUM_OUT-1:0] aged_room_i,
    input logic       [NUM_OUT-1:0]              out_busy_i
);

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_pair
      logic granted;
      logic counts;
      logic [WAIT_W-1:0] waited_q;

      assign granted = gnt_o[i].valid && gnt_o[i].port == PORT_W'(o);
      assign counts  = aged_head_i[i][o] && (aged_room_i[i][o] || out_busy_i[o]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          waited_q <= '0;
        end else if (!counts || granted) begin
          waited_q <= '0;
        end else if (waited_q != WAIT_W'(WAIT_BOUND)) begin
          waited_q <= waited_q + 1'b1;
        end
      end

      ReservedGrantedInBound :
      assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q < WAIT_W'(WAIT_BOUND));
    end
  end

endmodule
