// Assertion macros, compiled out for synthesis
`ifndef CSW_ASSERT_SVH
`define CSW_ASSERT_SVH

`ifndef SYNTHESIS
`define CSW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`define CSW_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : assume property (@(posedge clk) disable iff (!rst_n) (prop)) \
    else $error("%m: assumption %s failed", `"name`");
`define CSW_COVER(name, prop, clk = clk_i, rst_n = rst_ni) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (prop));
`define CSW_ASSERT_INIT(name, cond) \
  initial begin : name \
    if (!(cond)) $fatal(1, "%m: parameter check %s failed", `"name`"); \
  end
`else
`define CSW_ASSERT(name, prop, clk = clk_i, rst_n = rst_ni)
`define CSW_ASSUME(name, prop, clk = clk_i, rst_n = rst_ni)
`define CSW_COVER(name, prop, clk = clk_i, rst_n = rst_ni)
`define CSW_ASSERT_INIT(name, cond)
`endif

// A value that must not change in the cycle after hold was true. The last
// cycle is kept in registers of our own, because Verilator 5.052 gives a $past
// or $stable inside a generate loop one register for all iterations. The
// check is one clocked expression, so the proofs can read it too.
`ifndef SYNTHESIS
`define CSW_HELD_CHECK
`elsif FORMAL
`define CSW_HELD_CHECK
`endif

`ifdef CSW_HELD_CHECK
`define CSW_ASSERT_HELD(name, hold, value, clk = clk_i, rst_n = rst_ni) \
  if (1) begin : name \
    logic hold_q; \
    logic [$bits(value)-1:0] value_q; \
    always_ff @(posedge clk or negedge rst_n) begin \
      if (!rst_n) begin \
        hold_q  <= 1'b0; \
        value_q <= '0; \
      end else begin \
        hold_q  <= (hold); \
        value_q <= (value); \
      end \
    end \
    Held : assert property (@(posedge clk) disable iff (!rst_n) !hold_q || (value) == value_q); \
  end
`else
`define CSW_ASSERT_HELD(name, hold, value, clk = clk_i, rst_n = rst_ni)
`endif

`endif
