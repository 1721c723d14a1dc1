// Clock of the testbench, for the waits of the test classes
interface csw_clk_if (
    input logic clk
);
endinterface
