// Fixed-priority arbiter, lowest index wins
//
// The grant is the lowest set request bit. We find it with a Kogge-Stone
// prefix OR over the requests, so the depth grows with log2(N) rather than N.
// The index is an OR tree over the one-hot grant.
`include "csw_assert.svh"

module csw_prio_arb #(
    parameter int unsigned N = 4
) (
    input  logic [                    N-1:0] req_i,
    output logic [                    N-1:0] gnt_o,
    output logic [$clog2(N > 1 ? N : 2)-1:0] idx_o,
    output logic                             any_o
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);
  localparam int unsigned LEVELS = IDX_W;

  // Prefix OR, level l covers a window of 2**l requests
  logic [LEVELS:0][N-1:0] prefix;

  assign prefix[0] = req_i;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar i = 0; i < N; i++) begin : g_bit
      if (i >= (1 << level)) begin : g_merge
        assign prefix[level+1][i] = prefix[level][i] | prefix[level][i-(1<<level)];
      end else begin : g_pass
        assign prefix[level+1][i] = prefix[level][i];
      end
    end
  end

  // Grant where no lower request is seen
  assign gnt_o[0] = req_i[0];
  for (genvar i = 1; i < N; i++) begin : g_gnt
    assign gnt_o[i] = req_i[i] & ~prefix[LEVELS][i-1];
  end

  assign any_o = prefix[LEVELS][N-1];

  // Index encode
  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
    end
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, N >= 1)

`ifndef SYNTHESIS
  // The arbiter has no clock, so the checks are deferred immediate assertions.
  // They wait for known requests, because the inputs are X before reset.
  always_comb begin
    if (!$isunknown(req_i)) begin
      GntOneHot :
      assert final ($onehot0(gnt_o))
      else $error("%m: grant not one-hot");
      GntToReq :
      assert final ((gnt_o & ~req_i) == '0)
      else $error("%m: grant without request");
      AnyIffReq :
      assert final (any_o == (|req_i))
      else $error("%m: any_o disagrees with requests");
      GntIfAny :
      assert final (!any_o || gnt_o[idx_o])
      else $error("%m: index does not match grant");
    end
  end
`endif

endmodule
