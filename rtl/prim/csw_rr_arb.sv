// Round-robin arbiter with an iSLIP pointer
//
// The grant goes to the first requester at or after the pointer. We run a
// fixed-priority pick over twice the width, the masked requests in the low
// half and all requests in the high half, and fold the two halves, so the
// wrap-around costs no ripple. The pointer moves to one past the granted
// requester only in a cycle with update_i high, that is when the user has
// accepted the grant.
`include "csw_assert.svh"

module csw_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [                    N-1:0] req_i,
    input  logic                             update_i,
    output logic [                    N-1:0] gnt_o,
    output logic [$clog2(N > 1 ? N : 2)-1:0] idx_o,
    output logic                             any_o
);

  localparam int unsigned IDX_W = $clog2(N > 1 ? N : 2);

  if (N == 1) begin : g_single

    assign gnt_o = req_i;
    assign idx_o = '0;
    assign any_o = req_i[0];

    logic unused_update;
    assign unused_update = update_i;

  end else begin : g_multi

    // Requests at or after the pointer
    logic [N-1:0] mask_d, mask_q;
    logic [2*N-1:0] wide_req, wide_gnt;
    logic [$clog2(2 * N)-1:0] wide_idx;

    assign wide_req = {req_i, req_i & mask_q};

    csw_prio_arb #(
        .N(2 * N)
    ) u_pick (
        .req_i(wide_req),
        .gnt_o(wide_gnt),
        .idx_o(wide_idx),
        .any_o(any_o)
    );

    assign gnt_o = wide_gnt[N-1:0] | wide_gnt[2*N-1:N];

    // Index encode
    always_comb begin
      idx_o = '0;
      for (int unsigned i = 0; i < N; i++) begin
        idx_o |= gnt_o[i] ? IDX_W'(i) : '0;
      end
    end

    // Pointer update
    always_comb begin
      for (int unsigned i = 0; i < N; i++) begin
        mask_d[i] = IDX_W'(i) > idx_o;
      end
    end

    // An all-zero mask after the last requester behaves as the pointer at 0.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mask_q <= '1;
      end else if (update_i && any_o) begin
        mask_q <= mask_d;
      end
    end

    logic unused_wide_idx;
    assign unused_wide_idx = ^wide_idx;

    `CSW_ASSERT(MaskThermometer, ((mask_q << 1) & ~mask_q) == '0)

  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, N >= 1)
  `CSW_ASSERT(GntOneHot, $onehot0(gnt_o))
  `CSW_ASSERT(GntToReq, (gnt_o & ~req_i) == '0)
  `CSW_ASSERT(AnyIffReq, any_o == (|req_i))
  `CSW_ASSERT(IdxMatchesGnt, any_o |-> gnt_o[idx_o])
  `CSW_ASSERT(UpdateKnown, !$isunknown(update_i))

endmodule
