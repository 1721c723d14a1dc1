// Proof wrapper of csw_fifo: free handshakes, reset in the first cycle and
// whenever the inputs ask for it
module csw_fifo_formal #(
    parameter int unsigned DEPTH   = 3,
    parameter int unsigned WIDTH   = 4,
    parameter int unsigned RESET_W = 0
) (
    input logic             clk_i,
    input logic             reset_i,
    input logic             watch_i,
    input logic             valid_i,
    input logic [WIDTH-1:0] data_i,
    input logic             ready_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  logic                       ready;
  logic                       valid;
  logic [          WIDTH-1:0] data;
  logic [$clog2(DEPTH+1)-1:0] count;

  csw_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .RESET_W(RESET_W)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .valid_i(valid_i),
      .ready_o(ready),
      .data_i (data_i),
      .valid_o(valid),
      .ready_i(ready_i),
      .data_o (data),
      .count_o(count)
  );

  csw_fifo_props #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_props (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .watch_i(watch_i),
      .valid_i(valid_i),
      .ready_o(ready),
      .data_i (data_i),
      .valid_o(valid),
      .ready_i(ready_i),
      .data_o (data),
      .count_o(count)
  );

endmodule
