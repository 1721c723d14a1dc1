// Checks of csw_fifo that the proofs and the simulator share
//
// Every word pushed leaves once, unchanged and in push order. The proof
// follows one word that its wrapper picks (watch_i), and the simulator
// follows every word with a model queue.
module csw_fifo_props #(
    parameter  int unsigned DEPTH = 2,
    parameter  int unsigned WIDTH = 8,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             watch_i,
    input logic             valid_i,
    input logic             ready_o,
    input logic [WIDTH-1:0] data_i,
    input logic             valid_o,
    input logic             ready_i,
    input logic [WIDTH-1:0] data_o,
    input logic [CNT_W-1:0] count_o
);

  localparam logic [CNT_W:0] FULL = (CNT_W + 1)'(DEPTH);

  logic push, pop;

  assign push = valid_i && ready_o;
  assign pop  = valid_o && ready_i;

  // Words held, from the handshakes alone
  logic [CNT_W:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_q + (CNT_W + 1)'(push) - (CNT_W + 1)'(pop);
    end
  end

  HeldInRange :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q <= FULL);
  CountIsHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (CNT_W + 1)'(count_o) == held_q);
  ValidIffHeld :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (held_q != '0));
  ReadyIffRoom :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_o == (held_q != FULL));

`ifdef FORMAL

  // One watched word: how many words are ahead of it, and its value
  logic watching_q, seen_q;
  logic [CNT_W:0] ahead_q;
  logic [WIDTH-1:0] value_q;
  logic watched_leaves;

  assign watched_leaves = watching_q && pop && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      seen_q <= 1'b0;
      ahead_q <= '0;
      value_q <= '0;
    end else if (watching_q) begin
      if (pop) begin
        ahead_q <= ahead_q - 1'b1;
      end
      if (watched_leaves) begin
        watching_q <= 1'b0;
      end
    end else if (!seen_q && push && watch_i) begin
      watching_q <= 1'b1;
      seen_q <= 1'b1;
      ahead_q <= held_q - (CNT_W + 1)'(pop);
      value_q <= data_i;
    end
  end

  WatchedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watching_q || ahead_q < held_q);
  WatchedLeavesIntact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watched_leaves || data_o == value_q);

`else

  // Every word against a model queue
  logic [WIDTH-1:0] model[$];
  logic [WIDTH-1:0] expected;
  logic in_order;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model.delete();
    end else begin
      if (pop && model.size() != 0) begin
        void'(model.pop_front());
      end
      if (push) begin
        model.push_back(data_i);
      end
    end
  end

  always_comb begin
    expected = model.size() != 0 ? model[0] : '0;
    in_order = model.size() != 0 && data_o == expected;
  end

  WordsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> in_order);

`endif

endmodule
