// Simulation model of the ASAP7 fakeregfile_64x64 macro, not for synthesis
`include "csw_assert.svh"

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned WIDTH = 64;

  logic [WIDTH-1:0] mem_q[DEPTH];

  // Masked write
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, output held while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end
  end

  `CSW_ASSERT(ReadAddrKnown, ren_in |-> !$isunknown(raddr_in), rclk, 1'b1)
  `CSW_ASSERT(WriteAddrKnown, wen_in |-> !$isunknown(waddr_in), wclk, 1'b1)

endmodule
