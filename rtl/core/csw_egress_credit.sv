// Downstream link credits of one egress
//
// We count the credits the link partner has granted us: one dedicated flit
// per VC and the protected and general pools. A message is checked against
// the whole of its length when it is picked, and its payload flits are then
// held as a reservation on the two shared pools, so a started message never
// waits. Each flit spends by the link rule in the cycle it is loaded into the
// tx register, so the pool it names follows every credit returned up to two
// cycles before it is on tx. A class stalled for credit publishes zero, and
// the counters go on for the classes that still send.
`include "csw_assert.svh"

module csw_egress_credit
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned NUM_COPIES = 16,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned CRD_W = 7
) (
    input logic clk_i,
    input logic rst_ni,
    input logic link_up_i,
    // Classes stalled for credit
    input logic [NUM_CLASSES-1:0] stall_i,

    // Returns from the partner
    input logic crd_valid_i,
    input crd_t crd_i,

    // Flit loaded into the tx register, at most one per cycle, as a one-hot
    // VC
    input  logic  [NUM_VCS-1:0] spend_i,
    output pool_e               spend_pool_o,

    // Flit in the read stage, picked last cycle and loaded in this one
    input logic [NUM_VCS-1:0] pend_i,

    // Reservation, updated at the pick
    input logic [LEN_W-1:0] reserve_add_i,
    input logic             reserve_sub_i,

    // Credit on hand for the next pick, after the flit in the read stage.
    // Bit j of room_o[c] is set when class c holds at least j shared
    // credits. Bit j of room_keep_o is set when a class other than request
    // holds j + 1 of them (j > 0) or j while no general credit is held, so
    // that it leaves a general credit it finds.
    output logic [    NUM_VCS-1:0]                  ded_o,
    output logic [NUM_CLASSES-1:0][MAX_MSG_FLITS:0] room_o,
    output logic [MAX_MSG_FLITS:0]                  room_keep_o,
    output logic [            5:0]                  egr_credit_o[NUM_COPIES][NUM_CLASSES],
    // Credit overflow, the egress registers its report
    output logic                                    overflow_o
);

  localparam int unsigned GEN_CREDITS = IBUF_DEPTH - NUM_VCS - PROT_CREDITS;
  localparam int unsigned FIGURE_MAX = 63;

  logic [NUM_VCS-1:0] ded_d, ded_q;
  logic [CRD_W-1:0] prot_d, prot_q;
  logic [CRD_W-1:0] gen_d, gen_q;
  logic [CRD_W-1:0] reserve_d, reserve_q;
  logic [CRD_W-1:0] spare_d, spare_q;
  logic [5:0] figure_d[NUM_CLASSES];

  // Request VCs, which cannot take the protected pool
  localparam logic [NUM_VCS-1:0] REQ_VCS = NUM_VCS'((1 << VCS_PER_CLASS) - 1);

  // Spend by the link rule. The pool each VC would spend from is decoded
  // from registers, so the late one-hot spend only meets an AND-OR per pool.
  logic prot_held;
  logic [NUM_VCS-1:0] prot_vcs;
  logic [NUM_VCS-1:0] gen_vcs;
  logic spend_any;
  logic spend_ded;
  logic spend_prot;
  logic spend_gen;
  logic spend_shared;

  assign prot_held    = prot_q != '0;
  assign prot_vcs     = prot_held ? ~ded_q & ~REQ_VCS : '0;
  assign gen_vcs      = ~ded_q & ~prot_vcs;
  assign spend_any    = spend_i != '0;
  assign spend_ded    = (spend_i & ded_q) != '0;
  assign spend_prot   = (spend_i & prot_vcs) != '0;
  assign spend_gen    = (spend_i & gen_vcs) != '0;
  assign spend_shared = (spend_i & ~ded_q) != '0;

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

  logic pend_shared;

  assign pend_ded = (pend_i & ded_q) != '0;
  assign pend_shared = pend_i != '0 && !pend_ded;
  assign pend_prot = pend_shared && (pend_i & REQ_VCS) == '0 && prot_held;
  assign pend_gen = pend_shared && !pend_prot;
  assign ded_left = ded_q & ~pend_i;

  // Shared credit left after the open messages' reservations (spare), kept
  // as its own register with threshold flags, so the pick only reads flags.
  // The flit in the read stage moves each threshold up by one. Data flits
  // take protected credit before general, so a request sees only the part
  // of the general pool that the reservation cannot reach.
  localparam int unsigned STEPS = MAX_MSG_FLITS + 1;

  logic [STEPS:1] spare_ge_d, spare_ge_q;
  logic [STEPS:1] gen_ge_d, gen_ge_q;
  logic [MAX_MSG_FLITS:0] room_any;
  logic [MAX_MSG_FLITS:0] room_req;
  logic [MAX_MSG_FLITS:0] room_keep;

  assign room_any[0]  = 1'b1;
  assign room_req[0]  = 1'b1;
  assign room_keep[0] = 1'b1;

  // Room that keeps one shared credit back for a held request. With no
  // general credit held, a message that fits is covered by protected credit
  // alone and leaves the general pool untouched. There is no flag for seven
  // credits, so the longest message waits while the read stage holds a
  // shared flit, which keeps the spare flags as short as before.
  for (genvar step = 1; step <= MAX_MSG_FLITS; step++) begin : g_room
    logic spare_ok;
    logic gen_ok;
    logic keep_ok;
    assign spare_ok = pend_shared ? spare_ge_q[step+1] : spare_ge_q[step];
    assign gen_ok = pend_gen ? gen_ge_q[step+1] : gen_ge_q[step];
    assign room_any[step] = spare_ok;
    assign room_req[step] = spare_ok && gen_ok;
    if (step < MAX_MSG_FLITS) begin : g_keep
      assign keep_ok = pend_shared ? spare_ge_q[step+2] : spare_ge_q[step+1];
    end else begin : g_keep_top
      assign keep_ok = !pend_shared && spare_ge_q[step+1];
    end
    assign room_keep[step] = !gen_ge_q[1] ? spare_ok : keep_ok;
  end

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
    if (cls == int'(CLS_REQ)) begin : g_req
      assign room_o[cls] = room_req;
    end else begin : g_other
      assign room_o[cls] = room_any;
    end
  end

  assign ded_o = ded_left;
  assign room_keep_o = room_keep;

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

  // Next counts for no shared spend and for one, made from registers, the
  // returns and the reservation. The spend only selects between them.
  localparam int unsigned TAKES = MAX_MSG_FLITS + 2;

  logic [CRD_W-1:0] spare_base;
  logic [CRD_W-1:0] prot_base;
  logic [CRD_W-1:0] gen_base;
  logic [CRD_W-1:0] spare_less[TAKES+1];
  logic [CRD_W-1:0] spare_kept;
  logic [CRD_W-1:0] spare_spent;

  assign spare_base = spare_q + CRD_W'((prot_return || gen_return) && !overflow);
  assign prot_base  = prot_q + CRD_W'(prot_return && !overflow);
  assign gen_base   = gen_q + CRD_W'(gen_return && !overflow);

  // Shared credits taken, plus one so that a payload flit's release is 0.
  // A header reserves len and a payload flit releases one, never both, so
  // the release and each length select a take directly, with no adder.
  for (genvar take = 0; take <= TAKES; take++) begin : g_spare_less
    assign spare_less[take] = spare_base + CRD_W'(1) - CRD_W'(take);
  end

  always_comb begin
    spare_kept  = '0;
    spare_spent = '0;
    for (int unsigned len = 0; len + 1 < TAKES; len++) begin
      spare_kept |= {CRD_W{reserve_add_i == LEN_W'(len)}} & spare_less[len+1];
      spare_spent |= {CRD_W{reserve_add_i == LEN_W'(len)}} & spare_less[len+2];
    end
    if (reserve_sub_i) begin
      spare_kept  = spare_less[0];
      spare_spent = spare_less[1];
    end
  end

  always_comb begin
    ded_d = ded_q;
    prot_d = prot_q;
    gen_d = gen_q;
    reserve_d = reserve_q + CRD_W'(reserve_add_i) - CRD_W'(reserve_sub_i);
    spare_d = spend_shared ? spare_spent : spare_kept;

    ded_d = ded_d & ~spend_i;
    if (!overflow) begin
      ded_d = ded_d | ded_return;
    end

    prot_d = spend_prot ? prot_base - CRD_W'(1) : prot_base;
    gen_d  = spend_gen ? gen_base - CRD_W'(1) : gen_base;

    // Counters stay at zero while the link is down, and the open messages
    // are discarded with their reservations
    if (!link_up_i) begin
      ded_d = '0;
      prot_d = '0;
      gen_d = '0;
      reserve_d = '0;
      spare_d = '0;
    end

  end

  // Flags for the next cycle. This cycle's reservation and spend come late,
  // so they only select among compares made on the early sums, the spend
  // last.
  always_comb begin
    for (int unsigned step = 1; step <= STEPS; step++) begin
      logic ge_kept;
      logic ge_spent;
      ge_kept  = 1'b0;
      ge_spent = 1'b0;
      for (int unsigned len = 0; len + 1 < TAKES; len++) begin
        ge_kept |= reserve_add_i == LEN_W'(len) &&
            spare_base + CRD_W'(1) >= CRD_W'(step + len + 1);
        if (len + 2 < TAKES) begin
          ge_spent |= reserve_add_i == LEN_W'(len) &&
              spare_base + CRD_W'(1) >= CRD_W'(step + len + 2);
        end
      end
      if (reserve_sub_i) begin
        ge_kept  = spare_base + CRD_W'(1) >= CRD_W'(step);
        ge_spent = spare_base + CRD_W'(1) >= CRD_W'(step + 1);
      end
      spare_ge_d[step] = spend_shared ? ge_spent : ge_kept;
      gen_ge_d[step]   = spend_gen ? gen_base >= CRD_W'(step + 1) : gen_base >= CRD_W'(step);
      if (!link_up_i) begin
        spare_ge_d[step] = 1'b0;
        gen_ge_d[step]   = 1'b0;
      end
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
      if (stall_i[cls]) begin
        figure_d[cls] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ded_q <= '0;
      prot_q <= '0;
      gen_q <= '0;
      reserve_q <= '0;
      spare_q <= '0;
      spare_ge_q <= '0;
      gen_ge_q <= '0;
    end else begin
      ded_q <= ded_d;
      prot_q <= prot_d;
      gen_q <= gen_d;
      reserve_q <= reserve_d;
      spare_q <= spare_d;
      spare_ge_q <= spare_ge_d;
      gen_ge_q <= gen_ge_d;
    end
  end

  // Published figure, one register copy per ingress. Every ingress reads
  // the figure in its routing cycle, so a single register would drive a
  // wire to every port. The copies are marked dont_touch so that synthesis
  // keeps them apart instead of merging equal registers.
  for (genvar copy = 0; copy < NUM_COPIES; copy++) begin : g_figure
    (* dont_touch = "true" *) logic [NUM_CLASSES-1:0][5:0] figure_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        figure_q <= '0;
      end else begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          figure_q[cls] <= figure_d[cls];
        end
      end
    end

    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_class
      assign egr_credit_o[copy][cls] = figure_q[cls];
    end
  end
  assign overflow_o = overflow;

  // Checks
  `CSW_ASSERT_INIT(
      ParamCheck,
      VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && GEN_CREDITS >= 1 && NUM_COPIES >= 1)
  `CSW_ASSERT(ProtInRange, prot_q <= CRD_W'(PROT_CREDITS))
  `CSW_ASSERT(GenInRange, gen_q <= CRD_W'(GEN_CREDITS))
  `CSW_ASSERT(ReserveCovered, link_up_i |-> reserve_q + CRD_W'(pend_shared) <= prot_q + gen_q)
  `CSW_ASSERT(SpareMatches, spare_q == prot_q + gen_q - reserve_q)

  for (genvar step = 1; step <= STEPS; step++) begin : g_flag_check
    `CSW_ASSERT(SpareFlag, spare_ge_q[step] == (spare_q >= CRD_W'(step)))
    `CSW_ASSERT(GenFlag, gen_ge_q[step] == (gen_q >= CRD_W'(step)))
  end
  `CSW_ASSERT(ReserveOneWay, reserve_sub_i |-> reserve_add_i == '0)
  `CSW_ASSERT(TakeInRange,
              4'(reserve_add_i) + 4'(spend_shared) + 4'(!reserve_sub_i) < 4'(TAKES))

  // Next counts equal the plain sums with the spend decoded in full
  logic spend_prot_rule;
  logic spend_gen_rule;

  assign spend_prot_rule = spend_any && !spend_ded && (spend_i & REQ_VCS) == '0 && prot_held;
  assign spend_gen_rule  = spend_any && !spend_ded && !spend_prot_rule;

  `CSW_ASSERT(SpendProtRule, spend_prot == spend_prot_rule)
  `CSW_ASSERT(SpendGenRule, spend_gen == spend_gen_rule)
  `CSW_ASSERT(SpareNext, link_up_i |-> spare_d == spare_q +
              CRD_W'((prot_return || gen_return) && !overflow) -
              CRD_W'(spend_prot_rule || spend_gen_rule) - CRD_W'(reserve_add_i) +
              CRD_W'(reserve_sub_i))
  `CSW_ASSERT(ProtNext, link_up_i |-> prot_d == prot_q + CRD_W'(prot_return && !overflow) -
              CRD_W'(spend_prot_rule))
  `CSW_ASSERT(GenNext, link_up_i |-> gen_d == gen_q + CRD_W'(gen_return && !overflow) -
              CRD_W'(spend_gen_rule))
  `CSW_ASSERT(SpendOneHot, $onehot0(spend_i))
  `CSW_ASSERT(SpendHeld, spend_any |-> spend_ded || spend_prot || (spend_gen && gen_q != '0))
  `CSW_ASSERT(SpendOnlyUp, spend_any |-> link_up_i)
  `CSW_ASSERT(PendIsSpent, pend_i != '0 && link_up_i |-> spend_i == pend_i)
  `CSW_ASSERT(ReserveSubHeld, reserve_sub_i && link_up_i |-> reserve_q != '0)
  `CSW_ASSERT(ZeroWhileDown,
              !link_up_i |=> ded_q == '0 && prot_q == '0 && gen_q == '0 && reserve_q == '0)

endmodule
