// Simulation model of the ASAP7 fakeram7_64x256 macro, not for synthesis
`include "csw_assert.svh"

module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned WIDTH = 256;

  logic [WIDTH-1:0] mem_q[DEPTH];

  // A write leaves rd_out unchanged
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem_q[addr_in] <= wd_in;
    end
  end

  always_ff @(posedge clk) begin
    if (ce_in && !we_in) begin
      rd_out <= mem_q[addr_in];
    end
  end

  `CSW_ASSERT(EnableKnown, !$isunknown(ce_in), clk, 1'b1)
  `CSW_ASSERT(AccessKnown, ce_in |-> !$isunknown({we_in, addr_in}), clk, 1'b1)

endmodule
