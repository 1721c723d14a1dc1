// Downstream link credits of one egress
//
// We count the credits the link partner has granted us: one dedicated flit
// per VC and the protected and general pools. A message is checked against
// the whole of its length when it is picked, and its payload flits are then
// held as a reservation on the two shared pools, so a started message never
// waits. Each flit spends by the link rule in the cycle it is loaded into the
// tx register, so the pool it names follows every credit returned up to two
// cycles before it is on tx.
`include "csw_assert.svh"

module csw_egress_credit
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned PORT_ID = 0,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W = $clog2(NUM_VCS),
    localparam int unsigned CRD_W = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,

    // Returns from the partner
    input logic crd_valid_i,
    input crd_t crd_i,

    // Flit loaded into the tx register, at most one per cycle
    input  logic                 spend_i,
    input  logic  [VC_IDX_W-1:0] spend_vc_i,
    input  cls_e                 spend_cls_i,
    output pool_e                spend_pool_o,

    // Flit in the read stage, picked last cycle and loaded in this one
    input logic                pend_i,
    input logic [VC_IDX_W-1:0] pend_vc_i,
    input cls_e                pend_cls_i,

    // Reservation, updated at the pick
    input logic [LEN_W-1:0] reserve_add_i,
    input logic             reserve_sub_i,

    // Credit on hand for the next pick, after the flit in the read stage
    output logic     [    NUM_VCS-1:0]            ded_o,
    output logic     [NUM_CLASSES-1:0][CRD_W-1:0] shared_o,
    output logic     [            5:0]            egr_credit_o[NUM_CLASSES],
    output err_evt_t                              err_o
);

  localparam int unsigned GEN_CREDITS = IBUF_DEPTH - NUM_VCS - PROT_CREDITS;
  localparam int unsigned FIGURE_MAX = 63;

  logic [NUM_VCS-1:0] ded_d, ded_q;
  logic [CRD_W-1:0] prot_d, prot_q;
  logic [CRD_W-1:0] gen_d, gen_q;
  logic [CRD_W-1:0] reserve_d, reserve_q;
  logic [5:0] figure_d[NUM_CLASSES];
  logic [5:0] figure_q[NUM_CLASSES];
  err_evt_t err_d, err_q;

  // Spend by the link rule
  logic prot_held;
  logic spend_ded;
  logic spend_prot;
  logic spend_gen;

  assign prot_held  = prot_q != '0;
  assign spend_ded  = spend_i && ded_q[spend_vc_i];
  assign spend_prot = spend_i && !spend_ded && spend_cls_i != CLS_REQ && prot_held;
  assign spend_gen  = spend_i && !spend_ded && !spend_prot;

  always_comb begin
    if (spend_ded) begin
      spend_pool_o = POOL_DED;
    end else if (spend_prot) begin
      spend_pool_o = POOL_PROT;
    end else begin
      spend_pool_o = POOL_GEN;
    end
  end

  // The flit in the read stage spends in this cycle, after its pick was
  // checked, so the next pick sees the counters without it. Its pool only
  // depends on registers.
  logic pend_ded;
  logic pend_prot;
  logic pend_gen;
  logic [NUM_VCS-1:0] ded_left;
  logic [CRD_W-1:0] prot_left;
  logic [CRD_W-1:0] gen_left;

  assign pend_ded  = pend_i && ded_q[pend_vc_i];
  assign pend_prot = pend_i && !pend_ded && pend_cls_i != CLS_REQ && prot_held;
  assign pend_gen  = pend_i && !pend_ded && !pend_prot;

  always_comb begin
    ded_left = ded_q;
    if (pend_ded) begin
      ded_left[pend_vc_i] = 1'b0;
    end
  end

  assign prot_left = prot_q - CRD_W'(pend_prot);
  assign gen_left  = gen_q - CRD_W'(pend_gen);

  // Shared credit left after the open messages' reservations. Data flits
  // take protected credit before general, so a request sees only the part
  // of the general pool that the reservation cannot reach.
  logic [CRD_W-1:0] shared_any;
  logic [CRD_W-1:0] shared_req;

  assign shared_any = prot_left + gen_left - reserve_q;
  assign shared_req = (gen_left < shared_any) ? gen_left : shared_any;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    if (cls == int'(CLS_REQ)) begin : g_req
      assign shared_o[cls] = shared_req;
    end else begin : g_other
      assign shared_o[cls] = shared_any;
    end
  end

  assign ded_o = ded_left;

  // Return decode
  logic [NUM_VCS-1:0] ded_return;
  logic ded_overflow;
  logic prot_return;
  logic gen_return;
  logic overflow;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_ded_return
    assign ded_return[vc] = crd_valid_i && crd_i.pool == POOL_DED &&
        crd_i.cls == cls_e'(vc / VCS_PER_CLASS) && crd_i.vc == VC_W'(vc % VCS_PER_CLASS);
  end

  // A dedicated credit for a VC that this build does not have is an
  // overflow too, because its allotment is zero.
  assign ded_overflow = crd_valid_i && crd_i.pool == POOL_DED &&
      (ded_return == '0 || (ded_return & ded_q) != '0);
  assign prot_return = crd_valid_i && crd_i.pool == POOL_PROT;
  assign gen_return = crd_valid_i && crd_i.pool == POOL_GEN;
  assign overflow = link_up_i && crd_valid_i &&
      (ded_overflow || (prot_return && prot_q == CRD_W'(PROT_CREDITS)) ||
       (gen_return && gen_q == CRD_W'(GEN_CREDITS)) ||
       !(crd_i.pool inside {POOL_DED, POOL_PROT, POOL_GEN}));

  always_comb begin
    ded_d = ded_q;
    prot_d = prot_q;
    gen_d = gen_q;
    reserve_d = reserve_q + CRD_W'(reserve_add_i) - CRD_W'(reserve_sub_i);

    if (spend_ded) begin
      ded_d[spend_vc_i] = 1'b0;
    end
    if (!overflow) begin
      ded_d = ded_d | ded_return;
    end

    prot_d = prot_q + CRD_W'(prot_return && !overflow) - CRD_W'(spend_prot);
    gen_d  = gen_q + CRD_W'(gen_return && !overflow) - CRD_W'(spend_gen);

    // Counters stay at zero while the link is down, and the open messages
    // are discarded with their reservations.
    if (!link_up_i) begin
      ded_d = '0;
      prot_d = '0;
      gen_d = '0;
      reserve_d = '0;
    end
  end

  // Published figure per class
  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      logic [CRD_W-1:0] sum;
      sum = gen_q;
      if (cls != int'(CLS_REQ)) begin
        sum += prot_q;
      end
      for (int unsigned vc = 0; vc < VCS_PER_CLASS; vc++) begin
        sum += CRD_W'(ded_q[cls*VCS_PER_CLASS+vc]);
      end
      figure_d[cls] = (sum > CRD_W'(FIGURE_MAX)) ? 6'(FIGURE_MAX) : sum[5:0];
    end
  end

  // Overflow report
  always_comb begin
    err_d = '0;
    err_d.valid = overflow;
    err_d.etype = ERR_CRD_OVERFLOW;
    err_d.port = PORT_W'(PORT_ID);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ded_q <= '0;
      prot_q <= '0;
      gen_q <= '0;
      reserve_q <= '0;
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        figure_q[cls] <= '0;
      end
      err_q <= '0;
    end else begin
      ded_q <= ded_d;
      prot_q <= prot_d;
      gen_q <= gen_d;
      reserve_q <= reserve_d;
      figure_q <= figure_d;
      err_q <= err_d;
    end
  end

  assign egr_credit_o = figure_q;
  assign err_o = err_q;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck,
                   VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && GEN_CREDITS >= 1)
  `CSW_ASSERT(ProtInRange, prot_q <= CRD_W'(PROT_CREDITS))
  `CSW_ASSERT(GenInRange, gen_q <= CRD_W'(GEN_CREDITS))
  `CSW_ASSERT(ReserveCovered, reserve_q <= prot_left + gen_left)
  `CSW_ASSERT(SpendHeld, spend_i |-> spend_ded || spend_prot || (spend_gen && gen_q != '0))
  `CSW_ASSERT(SpendOnlyUp, spend_i |-> link_up_i)
  `CSW_ASSERT(PendIsSpent,
              pend_i |-> spend_i && spend_vc_i == pend_vc_i && spend_cls_i == pend_cls_i)
  `CSW_ASSERT(ReserveSubHeld, reserve_sub_i |-> reserve_q != '0)
  if ((NUM_VCS & (NUM_VCS - 1)) != 0) begin : g_vc_check
    `CSW_ASSERT(SpendVcInRange, spend_i |-> spend_vc_i < VC_IDX_W'(NUM_VCS))
  end
  `CSW_ASSERT(ZeroWhileDown,
              !link_up_i |=> ded_q == '0 && prot_q == '0 && gen_q == '0 && reserve_q == '0)

endmodule
