// Simulation model of the ASAP7 fakeram7_128x64 macro, not for synthesis
`include "csw_assert.svh"

module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned WIDTH = 64;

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
