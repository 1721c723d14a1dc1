// Tx arbitration of one egress
//
// A deficit round robin picks the class and a round-robin arbiter per class
// picks the VC, both from the same requests so they run side by side. Each
// class arbiter has one slot per VC and one more for the class's generated
// messages. A class keeps the turn while it has requests and deficit left,
// and a new round reloads every class with its weight once no requesting
// class has deficit. The state moves only when the user takes the winner.
// A class outside class_allow_i takes no part in the class pick. A flit
// that the egress bypasses in a cycle with no request here is charged to
// its class as a lone request would be.
`include "csw_assert.svh"

module csw_egress_arb
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned WEIGHT_W = 8
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic [    NUM_VCS-1:0]               vc_req_i,
    input  logic [NUM_CLASSES-1:0]               gen_req_i,
    input  logic [NUM_CLASSES-1:0]               class_allow_i,
    input  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] weight_i,
    input  logic                                 take_i,
    input  logic [NUM_CLASSES-1:0]               bypass_cls_i,
    output logic                                 win_valid_o,
    output logic [NUM_CLASSES-1:0]               win_cls_o,
    output logic                                 win_gen_o,
    output logic [    NUM_VCS-1:0]               win_vc_o
);

  localparam int unsigned SLOTS = VCS_PER_CLASS + 1;
  localparam int unsigned GEN_SLOT = VCS_PER_CLASS;

  // VC pick per class
  logic [NUM_CLASSES-1:0] class_any;
  logic [NUM_CLASSES-1:0] class_req;
  logic [NUM_CLASSES-1:0][SLOTS-1:0] slot_gnt;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    logic [SLOTS-1:0] slot_req;
    logic [$clog2(SLOTS)-1:0] unused_idx;

    assign slot_req = {gen_req_i[cls], vc_req_i[cls*VCS_PER_CLASS+:VCS_PER_CLASS]};

    csw_rr_arb #(
        .N(SLOTS)
    ) u_vc_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (slot_req),
        .update_i(take_i && win_cls_o[cls]),
        .gnt_o   (slot_gnt[cls]),
        .idx_o   (unused_idx),
        .any_o   (class_any[cls])
    );
  end

  assign class_req = class_any & class_allow_i;

  // Class pick
  logic [NUM_CLASSES-1:0][WEIGHT_W-1:0] deficit_d, deficit_q;
  logic [NUM_CLASSES-1:0] turn_d, turn_q;
  logic [NUM_CLASSES-1:0] has_deficit;
  logic [NUM_CLASSES-1:0] candidates;
  logic [2*NUM_CLASSES-1:0] wide_req;
  logic [2*NUM_CLASSES-1:0] wide_gnt;
  logic [NUM_CLASSES-1:0] after_turn;
  logic new_round;
  logic [$clog2(2 * NUM_CLASSES)-1:0] unused_class_idx;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_deficit
    assign has_deficit[cls] = deficit_q[cls] != '0;
  end

  assign new_round  = (class_req & has_deficit) == '0;
  assign candidates = new_round ? class_req : (class_req & has_deficit);

  // The class holding the turn ranks first, then the classes after it. The
  // turn is a one-hot, and after_turn marks it and every class above it.
  always_comb begin
    after_turn = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      for (int unsigned from = 0; from <= cls; from ++) begin
        after_turn[cls] |= turn_q[from];
      end
    end
  end

  assign wide_req = {candidates, candidates & after_turn};

  csw_prio_arb #(
      .N(2 * NUM_CLASSES)
  ) u_class_pick (
      .req_i(wide_req),
      .gnt_o(wide_gnt),
      .idx_o(unused_class_idx),
      .any_o(win_valid_o)
  );

  assign win_cls_o = wide_gnt[NUM_CLASSES-1:0] | wide_gnt[2*NUM_CLASSES-1:NUM_CLASSES];

  // Class charged this cycle, the winner or a bypassed flit's class
  logic charge;
  logic [NUM_CLASSES-1:0] charge_cls;
  logic charge_new_round;

  assign charge = (win_valid_o && take_i) || bypass_cls_i != '0;
  assign charge_cls = win_valid_o ? win_cls_o : bypass_cls_i;
  assign charge_new_round = win_valid_o ? new_round : (bypass_cls_i & has_deficit) == '0;

  // Deficit and turn update
  always_comb begin
    deficit_d = deficit_q;
    turn_d = turn_q;
    if (charge) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (charge_new_round) begin
          deficit_d[cls] = (weight_i[cls] == '0) ? WEIGHT_W'(1) : weight_i[cls];
        end
        if (charge_cls[cls]) begin
          deficit_d[cls] = deficit_d[cls] - 1'b1;
        end
      end

      // The turn stays with the winner until its deficit is spent
      turn_d = charge_cls;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (charge_cls[cls] && deficit_d[cls] == '0) begin
          turn_d = {charge_cls[NUM_CLASSES-2:0], charge_cls[NUM_CLASSES-1]};
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '0;
      turn_q <= NUM_CLASSES'(1);
    end else begin
      deficit_q <= deficit_d;
      turn_q <= turn_d;
    end
  end

  // Winner
  always_comb begin
    win_gen_o = 1'b0;
    win_vc_o  = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      if (win_cls_o[cls]) begin
        win_gen_o = slot_gnt[cls][GEN_SLOT];
        win_vc_o[cls*VCS_PER_CLASS+:VCS_PER_CLASS] = slot_gnt[cls][VCS_PER_CLASS-1:0];
      end
    end
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS)
  `CSW_ASSERT(TurnOneHot, $onehot(turn_q))
  `CSW_ASSERT(ClassOneHot, $onehot0(win_cls_o))
  `CSW_ASSERT(WinnerRequested, win_valid_o |-> (win_cls_o & class_req) != '0)
  `CSW_ASSERT(OneSlot, win_valid_o |-> $onehot({win_gen_o, win_vc_o}))
  `CSW_ASSERT(WinVcRequested, (win_vc_o & ~vc_req_i) == '0)
  `CSW_ASSERT(WinClassAllowed, (win_cls_o & ~class_allow_i) == '0)
  `CSW_ASSERT(WorkConserving, class_req != '0 |-> win_valid_o)
  `CSW_ASSERT(BypassAlone, bypass_cls_i != '0 |-> !win_valid_o && $onehot(bypass_cls_i))

endmodule
