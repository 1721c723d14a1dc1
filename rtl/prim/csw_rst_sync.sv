// Reset synchronizer, with a level for the logic and a level for the pin registers
//
// rst_no clears the logic asynchronously as soon as rst_ni falls and is
// released two edges after rst_ni rises. rst_pin_no is brought onto the
// clock in both directions by stages of its own, with no asynchronous clear,
// so the registers that drive the block's outputs can clear synchronously
// from it and change only at rising edges. Both levels are released at the
// same edge.
`include "csw_assert.svh"

module csw_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no,
    output logic rst_pin_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;
  logic [STAGES-1:0] pin_sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  // No asynchronous clear here, so that the pin level falls only at an edge
  always_ff @(posedge clk_i) begin
    pin_sync_q <= {pin_sync_q[STAGES-2:0], rst_ni};
  end

  assign rst_no = sync_q[STAGES-1];
  assign rst_pin_no = pin_sync_q[STAGES-1];

  // Checks
  `CSW_ASSERT(HeldInReset, !rst_ni |-> !rst_no, clk_i, 1'b1)
  `CSW_ASSERT(ReleaseAfterStages, $rose(rst_no) |-> $past(rst_ni, STAGES))
  `CSW_ASSERT(PinFollowsStages, rst_pin_no == $past(rst_ni, STAGES), clk_i, rst_ni)
  `CSW_ASSERT(PinReleasedWithLogic, rst_pin_no == rst_no, clk_i, rst_ni)

endmodule
