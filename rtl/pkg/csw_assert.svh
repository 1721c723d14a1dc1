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

`endif
