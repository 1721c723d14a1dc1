// Simulation model of the ASAP7 fakeram7_256x256 macro, not for synthesis
`include "csw_assert.svh"

module fakeram7_256x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 256;

  logic [WIDTH-1:0] mem_q[DEPTH];

`ifndef SYNTHESIS
  // Bits flipped by the testbench stay in the word until it is written, as
  // in a real cell
  string path;

  initial begin
    path = $sformatf("%m");
    csw_ram_model_pkg::register(path, DEPTH, WIDTH);
  end
`endif

  // A write leaves rd_out unchanged
  always_ff @(posedge clk) begin
`ifndef SYNTHESIS
    int unsigned flip_addr;
    csw_ram_model_pkg::word_t flip_mask;
    while (csw_ram_model_pkg::flip_path.size() != 0 &&
           csw_ram_model_pkg::take(path, flip_addr, flip_mask)) begin
      mem_q[flip_addr] <= mem_q[flip_addr] ^ flip_mask[WIDTH-1:0];
    end
`endif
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
