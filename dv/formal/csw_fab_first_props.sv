// Fence checks of a first fabric stage that the proofs and the simulator
// share
//
// Path o leads to middle element o mod NUM_MIDDLE. The stage registers the
// fence, so a grant decided in cycle t sees the fence of cycle t-1. The grant
// leaves the stage in cycle t+1, and the granted message's header leaves on
// its path in cycle t+2 if the grant was fast and the ingress sent the header
// at once, else in cycle t+3. A fence that is set therefore stops grants onto
// the element's paths at the stage's outputs from the second cycle, and new
// headers on them once it has been set for the cycles four and three before.
// Flits of messages granted earlier still follow their headers.
module csw_fab_first_props
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_MIDDLE = 4,
    localparam int unsigned NUM_IN     = 8,
    localparam int unsigned FENCE_AGE  = 4
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic       [NUM_MIDDLE-1:0] fence_i,
    input alloc_gnt_t                  gnt_o     [   NUM_IN],
    input fab_meta_t                   out_meta_o[NUM_PATHS]
);

  // Fence of the previous four cycles, clear before reset ends
  logic [FENCE_AGE-1:0][NUM_MIDDLE-1:0] fence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
    end else begin
      fence_q <= {fence_q[FENCE_AGE-2:0], fence_i};
    end
  end

  // Grants and new headers into a fenced element
  logic grant_ok, header_ok;

  always_comb begin
    grant_ok = 1'b1;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      if (gnt_o[i].valid && fence_q[1][32'(gnt_o[i].path)%NUM_MIDDLE]) begin
        grant_ok = 1'b0;
      end
    end
    header_ok = 1'b1;
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      if (out_meta_o[o].valid && out_meta_o[o].head && fence_q[FENCE_AGE-2][o%NUM_MIDDLE] &&
          fence_q[FENCE_AGE-1][o%NUM_MIDDLE]) begin
        header_ok = 1'b0;
      end
    end
  end

  NoGrantIntoFencedElement :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_ok);
  NoHeaderIntoFencedElement :
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_ok);

endmodule
