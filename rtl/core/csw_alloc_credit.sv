// Egress-buffer credits and class order of one allocator output
//
// We track the downstream buffer as a dedicated reserve per VC and a
// shared pool, with a count per VC of the flits it has charged to the shared
// pool. A grant is charged in the cycle after it (from a register), and the
// room flags are registered, so the only logic behind the grant is a small mux
// that corrects the flags for a single-flit grant made in this cycle. The
// output also keeps a deficit round robin over the classes in flits, with the
// tx weights of the egress, and gives the order in which its grant takes the
// classes, so that a congested egress receives its classes by their weights.
`include "csw_assert.svh"

module csw_alloc_credit
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    // Flits in the downstream buffer
    parameter int unsigned DEPTH = EBUF_DEPTH,
    // Inputs that can be granted this output
    parameter int unsigned NUM_CAND = 1,
    // Requests stop taking shared flits while this many are left, so requests
    // that stall at a blocked link never starve the other classes of the buffer
    parameter int unsigned REQ_KEEP = 16
) (
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  buf_crd_t                                           crd_i,
    // A grant this cycle, and which candidate has it (one-hot)
    input  logic                                               gnt_valid_i,
    input  logic          [   NUM_CAND-1:0]                    cand_gnt_i,
    input  cls_e                                               cand_cls_i  [NUM_CAND],
    input  logic          [       VC_W-1:0]                    cand_vc_i   [NUM_CAND],
    input  logic          [      LEN_W-1:0]                    cand_len_i  [NUM_CAND],
    // Candidate k, if granted, is granted at the aged level ahead of the order
    input  logic          [   NUM_CAND-1:0]                    cand_aged_i,
    // Class weights in flits per round, 0 acting as 1
    input  class_weight_t                                      weight_i,
    output logic          [NUM_CLASSES-1:0][VCS_PER_CLASS-1:0] room_o,
    output logic          [NUM_CLASSES-1:0]                    room_any_o,
    output logic          [NUM_CLASSES-1:0][         VC_W-1:0] low_vc_o,
    // Class a is granted ahead of class b at this output
    output logic          [NUM_CLASSES-1:0][  NUM_CLASSES-1:0] class_over_o
);

  localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int unsigned SMALL_RESERVE = 1;
  localparam int unsigned DATA_RESERVE = MAX_MSG_FLITS;
  localparam int unsigned RESERVED_FLITS = VCS_PER_CLASS * (3 * SMALL_RESERVE + DATA_RESERVE);
  localparam int unsigned SHARED_FLITS = DEPTH - RESERVED_FLITS;
  localparam int unsigned DED_W = $clog2(DATA_RESERVE + 1);
  localparam int unsigned SHR_W = $clog2(SHARED_FLITS + 1);
  localparam int unsigned SUM_W = $clog2(DEPTH + MAX_MSG_FLITS + 2);
  localparam int unsigned MSG_W = $clog2(MAX_MSG_FLITS + 1);

  // Reserve and largest message of a VC, indexed by global VC
  function automatic int unsigned vc_reserve(int unsigned gvc);
    return (gvc / VCS_PER_CLASS == int'(CLS_DAT)) ? DATA_RESERVE : SMALL_RESERVE;
  endfunction

  function automatic int unsigned vc_max_msg(int unsigned gvc);
    return (gvc / VCS_PER_CLASS == int'(CLS_DAT)) ? MAX_MSG_FLITS : 1;
  endfunction

  function automatic bit vc_is_req(int unsigned gvc);
    return gvc / VCS_PER_CLASS == int'(CLS_REQ);
  endfunction

  // The granted message
  logic [CLS_W-1:0] gnt_cls;
  logic [ VC_W-1:0] gnt_vc;
  logic [LEN_W-1:0] gnt_len;
  logic gnt_aged;

  assign gnt_aged = (cand_gnt_i & cand_aged_i) != '0;

  always_comb begin
    gnt_cls = '0;
    gnt_vc  = '0;
    gnt_len = '0;
    for (int unsigned k = 0; k < NUM_CAND; k++) begin
      gnt_cls |= cand_gnt_i[k] ? CLS_W'(cand_cls_i[k]) : '0;
      gnt_vc |= cand_gnt_i[k] ? cand_vc_i[k] : '0;
      gnt_len |= cand_gnt_i[k] ? cand_len_i[k] : '0;
    end
  end

  // Registered credit and grant
  buf_crd_t crd_q;
  logic charge_valid_q;
  logic charge_aged_q;
  logic [GVC_W-1:0] charge_gvc_q;
  logic [CLS_W-1:0] charge_cls_q;
  logic [NUM_CLASSES-1:0] charge_cls_hot_q;
  logic [MSG_W-1:0] charge_flits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_q <= '0;
      charge_valid_q <= 1'b0;
      charge_aged_q <= 1'b0;
      charge_gvc_q <= '0;
      charge_cls_q <= '0;
      charge_cls_hot_q <= NUM_CLASSES'(1);
      charge_flits_q <= '0;
    end else begin
      crd_q <= crd_i;
      charge_valid_q <= gnt_valid_i;
      charge_aged_q <= gnt_aged;
      charge_gvc_q <= GVC_W'(int'(gnt_cls) * VCS_PER_CLASS + int'(gnt_vc));
      charge_cls_q <= gnt_cls;
      charge_cls_hot_q <= NUM_CLASSES'(1) << gnt_cls;
      charge_flits_q <= MSG_W'(gnt_len) + MSG_W'(1);
    end
  end

  logic [GVC_W-1:0] crd_gvc;
  assign crd_gvc = GVC_W'(int'(crd_q.cls) * VCS_PER_CLASS + int'(crd_q.vc));

  // Counters
  logic [NUM_VCS-1:0][DED_W-1:0] ded_q, ded_d;
  logic [NUM_VCS-1:0][SHR_W-1:0] charged_q, charged_d;
  logic [SHR_W-1:0] shared_q, shared_d;

  // Return first, then the charge. Both prefer the dedicated reserve, so the
  // result does not depend on this order.
  logic [NUM_VCS-1:0][DED_W-1:0] ded_ret;
  logic [NUM_VCS-1:0][SHR_W-1:0] charged_ret;
  logic [NUM_VCS-1:0][MSG_W-1:0] take_ded;
  logic [NUM_VCS-1:0][MSG_W-1:0] take_shared;
  logic ret_to_shared;
  logic [MSG_W-1:0] over;

  always_comb begin
    ret_to_shared = 1'b0;
    over = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      ded_ret[v] = ded_q[v];
      charged_ret[v] = charged_q[v];
      if (crd_q.valid && crd_gvc == GVC_W'(v)) begin
        if (charged_q[v] != '0) begin
          charged_ret[v] = charged_q[v] - SHR_W'(1);
          ret_to_shared  = 1'b1;
        end else begin
          ded_ret[v] = ded_q[v] + DED_W'(1);
        end
      end

      take_ded[v] = '0;
      take_shared[v] = '0;
      if (charge_valid_q && charge_gvc_q == GVC_W'(v)) begin
        if (MSG_W'(ded_ret[v]) >= charge_flits_q) begin
          take_ded[v] = charge_flits_q;
        end else begin
          take_ded[v] = MSG_W'(ded_ret[v]);
          take_shared[v] = charge_flits_q - MSG_W'(ded_ret[v]);
        end
      end
      ded_d[v] = ded_ret[v] - DED_W'(take_ded[v]);
      charged_d[v] = charged_ret[v] + SHR_W'(take_shared[v]);
      over |= take_shared[v];
    end
    shared_d = shared_q + SHR_W'(ret_to_shared) - SHR_W'(over);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        ded_q[v] <= DED_W'(vc_reserve(v));
      end
      charged_q <= '0;
      shared_q  <= SHR_W'(SHARED_FLITS);
    end else begin
      ded_q <= ded_d;
      charged_q <= charged_d;
      shared_q <= shared_d;
    end
  end

  // Room flags on the updated counters, without and with one more flit
  // taken. A request VC sees only the shared flits above REQ_KEEP, which is
  // not linear in the shared count, so its flags after a single-flit grant
  // are worked out for its own grant and for a shared flit taken by another
  // VC.
  logic [NUM_VCS-1:0] room_base, room_own, room_other, ded_empty;
  logic [NUM_VCS-1:0][SUM_W-1:0] space;
  logic [SHR_W-1:0] shared_req, shared_req_less;

  assign shared_req = (shared_d > SHR_W'(REQ_KEEP)) ? shared_d - SHR_W'(REQ_KEEP) : '0;
  assign shared_req_less = (shared_d > SHR_W'(REQ_KEEP + 1)) ? shared_d - SHR_W'(REQ_KEEP + 1) : '0;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      ded_empty[v] = ded_d[v] == '0;
      if (vc_is_req(v)) begin
        space[v] = SUM_W'(ded_d[v]) + SUM_W'(shared_req);
        room_base[v] = space[v] >= SUM_W'(1);
        room_other[v] = SUM_W'(ded_d[v]) + SUM_W'(shared_req_less) >= SUM_W'(1);
        room_own[v] = ded_empty[v] ? room_other[v] : space[v] >= SUM_W'(2);
      end else begin
        space[v] = SUM_W'(ded_d[v]) + SUM_W'(shared_d);
        room_base[v] = space[v] >= SUM_W'(vc_max_msg(v));
        room_other[v] = space[v] >= SUM_W'(vc_max_msg(v) + 1);
        room_own[v] = room_other[v];
      end
    end
  end

  // Correction for this cycle's grant. A single flit lowers the room of its
  // own VC, and of every VC when it must come from the shared pool. A longer
  // message keeps the output busy next cycle, so its flags are simply cleared.
  // The correction is formed for every candidate and the grant only selects
  // one, because the grant arrives last.
  logic [NUM_CAND-1:0][NUM_VCS-1:0] cand_room;
  logic [NUM_VCS-1:0] room_d, room_q;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CAND; k++) begin
      logic [NUM_VCS-1:0] hot;
      logic from_shared;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        hot[v] = GVC_W'(int'(cand_cls_i[k]) * VCS_PER_CLASS + int'(cand_vc_i[k])) == GVC_W'(v);
      end
      from_shared = (hot & ded_empty) != '0;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        if (cand_len_i[k] != '0) begin
          cand_room[k][v] = 1'b0;
        end else if (hot[v]) begin
          cand_room[k][v] = room_own[v];
        end else if (from_shared) begin
          cand_room[k][v] = room_other[v];
        end else begin
          cand_room[k][v] = room_base[v];
        end
      end
    end
  end

  always_comb begin
    room_d = '0;
    for (int unsigned k = 0; k < NUM_CAND; k++) begin
      room_d |= cand_gnt_i[k] ? cand_room[k] : '0;
    end
    if (!gnt_valid_i) begin
      room_d = room_base;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '1;
    end else begin
      room_q <= room_d;
    end
  end

  // Flags per class and the lowest VC with room
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      room_any_o[c] = 1'b0;
      low_vc_o[c]   = '0;
      for (int unsigned v = VCS_PER_CLASS; v > 0; v--) begin
        room_o[c][v-1] = room_q[c*VCS_PER_CLASS+v-1];
        if (room_q[c*VCS_PER_CLASS+v-1]) begin
          room_any_o[c] = 1'b1;
          low_vc_o[c]   = VC_W'(v - 1);
        end
      end
    end
  end

  // Class order. The deficits take the registered grant of the last cycle.
  // A grant may overdraw its class, which then carries the debt into the
  // next round, so messages longer than a weight still get their share. A
  // new round sets every class to its weight less its debt. It starts once
  // no class has deficit left, and also before a plain grant of a class
  // without deficit, which the order allows only when no class with deficit
  // asks. An aged grant is made ahead of the order, so while any class has
  // deficit it is charged to its class without a round, even into debt, and
  // it never moves the turn. After a plain grant the class that took the last
  // flit keeps the turn while it has deficit. The order runs from the turn,
  // classes with deficit first.
  localparam int unsigned DEF_W = CLASS_WEIGHT_W + 1;
  typedef logic signed [DEF_W-1:0] deficit_t;
  typedef logic signed [DEF_W+1:0] deficit_sum_t;
  localparam deficit_t MAX_DEBT = deficit_t'(MAX_MSG_FLITS - 1);

  deficit_t deficit_q[NUM_CLASSES], deficit_d[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] has_deficit_q, has_deficit_d;
  // A charge of the class starts a round first
  logic [NUM_CLASSES-1:0] round_first_q, round_first_d;
  logic [CLS_W-1:0] charge_turn;
  // The order as the grant stage sees it
  logic [NUM_CLASSES-1:0] order_deficit_q, order_deficit_d;
  logic [CLS_W-1:0] turn_q, turn_d;

  // Every value and flag that a charge can lead to is formed from registers
  // for each class as the charged one, and the registered class of the grant
  // only selects among them, so the charge is one adder deep. The sums are
  // two bits wider because two new rounds add a weight twice, and what is
  // kept fits a deficit again.
  deficit_sum_t weight[NUM_CLASSES], debt[NUM_CLASSES], flits;
  deficit_sum_t once[NUM_CLASSES], twice[NUM_CLASSES];
  deficit_sum_t left_each[NUM_CLASSES], refill_each[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] once_positive, twice_positive;
  logic [NUM_CLASSES-1:0] round_each, left_positive_each, left_clamped_each, spent_each, keep_each;

  assign flits = deficit_sum_t'(charge_flits_q);

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      weight[c] = (weight_i[c] == '0) ? deficit_sum_t'(1) : deficit_sum_t'(weight_i[c]);
      debt[c] = (deficit_q[c] < 0) ? deficit_sum_t'(deficit_q[c]) : '0;
      once[c] = weight[c] + debt[c];
      twice[c] = weight[c] + weight[c] + debt[c];
      once_positive[c] = once[c] > 0;
      twice_positive[c] = twice[c] > 0;
    end

    // Class c as the charged one: its deficit after the charge, and after
    // a new round that follows it. Whether c starts a round before its
    // charge is registered with the grant, so it needs no compare and
    // selects the adders' operands straight from a register.
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      logic [NUM_CLASSES-1:0] others;
      logic refill_positive;
      round_each[c] = round_first_q[c];
      if (round_each[c]) begin
        left_each[c] = weight[c] + debt[c] - flits;
        refill_each[c] = weight[c] + weight[c] + debt[c] - flits;
        others = once_positive;
      end else begin
        left_each[c] = deficit_sum_t'(deficit_q[c]) - flits;
        refill_each[c] = weight[c] + deficit_sum_t'(deficit_q[c]) - flits;
        others = has_deficit_q;
      end
      others[c] = 1'b0;
      left_positive_each[c] = left_each[c] > 0;
      left_clamped_each[c] = left_each[c] < -deficit_sum_t'(MAX_DEBT);
      refill_positive = left_clamped_each[c] ? weight[c] > deficit_sum_t'(MAX_DEBT) : refill_each[c] > 0;
      spent_each[c] = !left_positive_each[c] && others == '0;
      keep_each[c] = left_positive_each[c] || (spent_each[c] && refill_positive);
    end
  end

  // The charged class selects
  logic charge_round, all_spent, left_clamped, charge_keeps;
  deficit_sum_t left, refill, charged_weight;

  always_comb begin
    charge_round = (charge_cls_hot_q & round_each) != '0;
    all_spent = (charge_cls_hot_q & spent_each) != '0;
    left_clamped = (charge_cls_hot_q & left_clamped_each) != '0;
    charge_keeps = (charge_cls_hot_q & keep_each) != '0;
    left = '0;
    refill = '0;
    charged_weight = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      left |= charge_cls_hot_q[c] ? left_each[c] : '0;
      refill |= charge_cls_hot_q[c] ? refill_each[c] : '0;
      charged_weight |= charge_cls_hot_q[c] ? weight[c] : '0;
    end

    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      deficit_d[c] = deficit_q[c];
      has_deficit_d[c] = has_deficit_q[c];
      if (charge_valid_q) begin
        if (charge_cls_hot_q[c] && all_spent) begin
          deficit_d[c] = deficit_t'(left_clamped ? charged_weight - deficit_sum_t'(MAX_DEBT) : refill);
        end else if (charge_cls_hot_q[c]) begin
          deficit_d[c] = left_clamped ? -MAX_DEBT : deficit_t'(left);
        end else if (all_spent) begin
          deficit_d[c] = deficit_t'(charge_round ? twice[c] : once[c]);
        end else if (charge_round) begin
          deficit_d[c] = deficit_t'(once[c]);
        end

        if (charge_cls_hot_q[c]) begin
          has_deficit_d[c] = charge_keeps;
        end else if (all_spent) begin
          has_deficit_d[c] = charge_round ? twice_positive[c] : once_positive[c];
        end else if (charge_round) begin
          has_deficit_d[c] = once_positive[c];
        end
      end
    end

    charge_turn = turn_q;
    if (charge_valid_q && !charge_aged_q) begin
      charge_turn = charge_keeps ? charge_cls_q : charge_cls_q + CLS_W'(1);
    end
  end

  // Order for the next cycle. The deficits lag by one grant, so the order
  // is corrected for a single-flit grant of this cycle: for each class as
  // the granted one, plain and aged, we work out its flags and turn after one
  // flit from the deficits after the charge, including a new round before or
  // after it, and the grant only selects one. The aged flags of the
  // candidates settle with their classes, well ahead of the grant. An aged
  // grant differs from a plain one only where its class has no deficit and
  // another class has, and there it leaves the flags as they are. A longer
  // grant keeps the output busy in the next cycle, by when the charge has
  // caught up. The one case left out is a round before the charge that
  // leaves no class with deficit, which needs every other class in debt of
  // its weight or more.
  //
  // Per class, from the deficit D after the charge: whether D is at most one
  // flit (one_left), and whether a round that starts now leaves it above 0
  // (next_round) or above 1 (keep_round). A round makes it the weight less
  // any debt. These are formed from registers for every way the charge can
  // go, like the charge itself, and selected the same way, so that no adder
  // follows the charge on the way into the order.
  logic [NUM_CLASSES-1:0] next_round, keep_round, one_left, keep_turn_each;
  logic [NUM_CLASSES-1:0] order_each[NUM_CLASSES], order_aged_each[NUM_CLASSES];
  deficit_sum_t thrice[NUM_CLASSES], refill_twice[NUM_CLASSES], clamped_twice[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] weight_above_one;
  logic [NUM_CLASSES-1:0] stay_next, stay_keep, stay_one;
  logic [NUM_CLASSES-1:0] once_next, once_keep, once_one;
  logic [NUM_CLASSES-1:0] twice_next, twice_keep, twice_one;
  logic [NUM_CLASSES-1:0] left_next, left_keep, left_one;
  logic [NUM_CLASSES-1:0] spent_next, spent_keep, spent_one;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      logic clamped_over;
      thrice[c] = weight[c] + weight[c] + weight[c] + debt[c];
      refill_twice[c] = weight[c] + refill_each[c];
      clamped_twice[c] = weight[c] + weight[c] - deficit_sum_t'(MAX_DEBT);
      weight_above_one[c] = weight[c] > 1;
      clamped_over = weight[c] > deficit_sum_t'(MAX_DEBT);

      // Not charged: no round, one round or two
      stay_next[c] = once_positive[c];
      stay_keep[c] = once[c] > 1;
      stay_one[c] = deficit_q[c] <= 1;
      once_next[c] = twice_positive[c];
      once_keep[c] = once_positive[c] ? weight_above_one[c] : twice[c] > 1;
      once_one[c] = once[c] <= 1;
      twice_next[c] = thrice[c] > 0;
      twice_keep[c] = twice_positive[c] ? weight_above_one[c] : thrice[c] > 1;
      twice_one[c] = twice[c] <= 1;

      // Charged, with and without the round after the charge
      if (left_clamped_each[c]) begin
        left_next[c] = clamped_over;
        left_keep[c] = weight[c] > deficit_sum_t'(MAX_DEBT) + 1;
        left_one[c] = 1'b1;
        spent_next[c] = clamped_twice[c] > 0;
        spent_keep[c] = clamped_over ? weight_above_one[c] : clamped_twice[c] > 1;
        spent_one[c] = weight[c] - deficit_sum_t'(MAX_DEBT) <= 1;
      end else begin
        left_next[c] = refill_each[c] > 0;
        left_keep[c] = left_positive_each[c] ? weight_above_one[c] : refill_each[c] > 1;
        left_one[c] = left_each[c] <= 1;
        spent_next[c] = refill_twice[c] > 0;
        spent_keep[c] = refill_each[c] > 0 ? weight_above_one[c] : refill_twice[c] > 1;
        spent_one[c] = refill_each[c] <= 1;
      end
    end

    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      next_round[c] = stay_next[c];
      keep_round[c] = stay_keep[c];
      one_left[c] = stay_one[c];
      if (charge_valid_q) begin
        if (charge_cls_hot_q[c] && all_spent) begin
          next_round[c] = spent_next[c];
          keep_round[c] = spent_keep[c];
          one_left[c] = spent_one[c];
        end else if (charge_cls_hot_q[c]) begin
          next_round[c] = left_next[c];
          keep_round[c] = left_keep[c];
          one_left[c] = left_one[c];
        end else if (all_spent && charge_round) begin
          next_round[c] = twice_next[c];
          keep_round[c] = twice_keep[c];
          one_left[c] = twice_one[c];
        end else if (all_spent || charge_round) begin
          next_round[c] = once_next[c];
          keep_round[c] = once_keep[c];
          one_left[c] = once_one[c];
        end
      end
    end

    for (int unsigned g = 0; g < NUM_CLASSES; g++) begin
      logic [NUM_CLASSES-1:0] others;
      others = has_deficit_d;
      others[g] = 1'b0;
      if (!has_deficit_d[g]) begin
        order_each[g] = next_round;
        order_each[g][g] = keep_round[g];
        keep_turn_each[g] = keep_round[g];
      end else if (!one_left[g]) begin
        order_each[g] = has_deficit_d;
        keep_turn_each[g] = 1'b1;
      end else if (others != '0) begin
        order_each[g] = others;
        keep_turn_each[g] = 1'b0;
      end else begin
        order_each[g] = next_round;
        order_each[g][g] = 1'b1;
        keep_turn_each[g] = 1'b1;
      end
      order_aged_each[g] = (!has_deficit_d[g] && others != '0) ? has_deficit_d : order_each[g];
    end
  end

  // Class and level of the grant, one-hot over the eight class and level
  // pairs. Every candidate's pair settles ahead of the grant, so the grant
  // only selects, and the pair then selects the order and turn it leaves.
  // A plain grant starts a round first when its class has no deficit, an
  // aged one only when no class has.
  logic [NUM_CAND-1:0][NUM_CLASSES-1:0] cand_plain_hot, cand_aged_hot;
  logic [NUM_CLASSES-1:0] gnt_plain_hot, gnt_aged_hot;

  always_comb begin
    for (int unsigned k = 0; k < NUM_CAND; k++) begin
      for (int unsigned g = 0; g < NUM_CLASSES; g++) begin
        cand_plain_hot[k][g] = cand_cls_i[k] == cls_e'(g) && !cand_aged_i[k];
        cand_aged_hot[k][g]  = cand_cls_i[k] == cls_e'(g) && cand_aged_i[k];
      end
    end

    gnt_plain_hot = '0;
    gnt_aged_hot  = '0;
    for (int unsigned k = 0; k < NUM_CAND; k++) begin
      gnt_plain_hot |= cand_gnt_i[k] ? cand_plain_hot[k] : '0;
      gnt_aged_hot |= cand_gnt_i[k] ? cand_aged_hot[k] : '0;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      round_first_d[c] = !has_deficit_d[c] && (!gnt_aged || has_deficit_d == '0);
    end

    order_deficit_d = gnt_valid_i ? '0 : has_deficit_d;
    turn_d = (gnt_valid_i && !gnt_aged) ? '0 : charge_turn;
    for (int unsigned g = 0; g < NUM_CLASSES; g++) begin
      order_deficit_d |= gnt_plain_hot[g] ? order_each[g] : '0;
      order_deficit_d |= gnt_aged_hot[g] ? order_aged_each[g] : '0;
      turn_d |= gnt_plain_hot[g] ? (keep_turn_each[g] ? CLS_W'(g) : CLS_W'(g + 1)) : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deficit_q <= '{default: '0};
      has_deficit_q <= '0;
      round_first_q <= '1;
      turn_q <= '0;
      order_deficit_q <= '0;
    end else begin
      deficit_q <= deficit_d;
      has_deficit_q <= has_deficit_d;
      round_first_q <= round_first_d;
      turn_q <= turn_d;
      order_deficit_q <= order_deficit_d;
    end
  end

  // A class with deficit goes ahead of one without, and otherwise the class
  // that comes first going round from the turn
  always_comb begin
    for (int unsigned a = 0; a < NUM_CLASSES; a++) begin
      for (int unsigned b = 0; b < NUM_CLASSES; b++) begin
        logic [CLS_W-1:0] from_turn_a, from_turn_b;
        from_turn_a = CLS_W'(a) - turn_q;
        from_turn_b = CLS_W'(b) - turn_q;
        if (order_deficit_q[a] != order_deficit_q[b]) begin
          class_over_o[a][b] = order_deficit_q[a];
        end else begin
          class_over_o[a][b] = from_turn_a < from_turn_b;
        end
      end
    end
  end

  // Checks
  `CSW_ASSERT_INIT(
      ParamCheck,
      VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && DEPTH > RESERVED_FLITS && SHARED_FLITS > REQ_KEEP)

  logic [NUM_VCS-1:0] ded_ok, charged_ok;
  logic [SUM_W+SHR_W-1:0] charged_sum;

  always_comb begin
    charged_sum = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      ded_ok[v] = ded_q[v] <= DED_W'(vc_reserve(v));
      charged_ok[v] = charged_q[v] == '0 || ded_q[v] == '0;
      charged_sum += (SUM_W + SHR_W)'(charged_q[v]);
    end
  end

  // The charge as the rule states it, one step after the other, with the
  // turn kept apart from the design's
  deficit_t rule_deficit[NUM_CLASSES];
  deficit_t rule_left;
  logic rule_round, rule_spent, rule_none;
  logic [CLS_W-1:0] rule_turn_q, rule_turn;
  logic [NUM_CLASSES-1:0] rule_ok, rule_positive, debt_ok;

  always_comb begin
    rule_none = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      rule_none &= deficit_q[c] <= 0;
    end
    rule_round   = charge_aged_q ? rule_none : deficit_q[charge_cls_q] <= 0;
    rule_deficit = deficit_q;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (rule_round) begin
        rule_deficit[c] = deficit_t'(weight[c]) + ((deficit_q[c] < 0) ? deficit_q[c] : '0);
      end
    end
    rule_left = rule_deficit[charge_cls_q] - deficit_t'(charge_flits_q);
    rule_deficit[charge_cls_q] = (rule_left < -MAX_DEBT) ? -MAX_DEBT : rule_left;
    rule_spent = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      rule_spent &= rule_deficit[c] <= 0;
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (rule_spent) begin
        rule_deficit[c] = deficit_t'(weight[c]) + rule_deficit[c];
      end
      rule_ok[c] = deficit_d[c] == rule_deficit[c];
      rule_positive[c] = deficit_q[c] > 0;
      debt_ok[c] = deficit_q[c] >= -MAX_DEBT;
    end

    rule_turn = rule_turn_q;
    if (charge_valid_q && !charge_aged_q) begin
      rule_turn = (rule_deficit[charge_cls_q] > 0) ? charge_cls_q : charge_cls_q + CLS_W'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rule_turn_q <= '0;
    end else begin
      rule_turn_q <= rule_turn;
    end
  end

  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] order_ok;

  // The order that a grant was made by, and the weights of the cycle before,
  // kept for the checks. The order after a single-flit grant must equal the
  // flags and turn of its charge in the next cycle, unless the weights moved
  // or the charge starts a round before and after it.
  logic [NUM_CLASSES-1:0] shown_deficit_q;
  class_weight_t check_weight_q;
  logic weight_moved_q, weight_steady, order_exact;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_deficit_q <= '0;
      check_weight_q  <= '0;
      weight_moved_q  <= 1'b1;
    end else begin
      shown_deficit_q <= order_deficit_q;
      check_weight_q  <= weight_i;
      weight_moved_q  <= check_weight_q != weight_i;
    end
  end

  assign weight_steady = check_weight_q == weight_i && !weight_moved_q;
  assign order_exact = charge_valid_q && charge_flits_q == MSG_W'(1) && check_weight_q == weight_i &&
      !(charge_round && all_spent);

  always_comb begin
    for (int unsigned a = 0; a < NUM_CLASSES; a++) begin
      for (int unsigned b = 0; b < NUM_CLASSES; b++) begin
        order_ok[a][b] = (a == b) ? !class_over_o[a][b] : class_over_o[a][b] != class_over_o[b][a];
      end
    end
  end

  `CSW_ASSERT(ClassOrderTotal, &order_ok)
  `CSW_ASSERT(DebtInRange, &debt_ok)
  `CSW_ASSERT(FlagsAreDeficits, has_deficit_q == rule_positive)
  `CSW_ASSERT(ChargeClassOneHot, charge_cls_hot_q == NUM_CLASSES'(1) << charge_cls_q)
  `CSW_ASSERT(ChargeByRule, charge_valid_q |-> &rule_ok)
  `CSW_ASSERT(TurnByRule, charge_turn == rule_turn)
  logic [NUM_CLASSES-1:0] round_flags_ok;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      deficit_sum_t after_round;
      after_round = weight[c] + ((deficit_d[c] < 0) ? deficit_sum_t'(deficit_d[c]) : '0);
      round_flags_ok[c] = next_round[c] == (after_round > 0) && one_left[c] == (deficit_d[c] <= 1) &&
          (deficit_d[c] > 0 || keep_round[c] == (after_round > 1));
    end
  end

  `CSW_ASSERT(RoundFlagsByRule, &round_flags_ok)
  `CSW_ASSERT(OrderExact,
              order_exact |-> order_deficit_q == has_deficit_d && turn_q == charge_turn)
  `CSW_ASSERT(ShownClassHasDeficit,
              charge_valid_q && shown_deficit_q[charge_cls_q] && weight_steady |->
              deficit_q[charge_cls_q] > 0)
  `CSW_ASSERT(NoDebtClamped, charge_valid_q && has_deficit_q[charge_cls_q] |-> !left_clamped)
  `CSW_ASSERT(DedicatedInRange, &ded_ok)
  `CSW_ASSERT(SharedOnlyWhenDedicatedEmpty, &charged_ok)
  `CSW_ASSERT(SharedConserved,
              charged_sum + (SUM_W + SHR_W)'(shared_q) == (SUM_W + SHR_W)'(SHARED_FLITS))

  logic [SUM_W-1:0] charge_space;
  logic crd_owed;

  assign charge_space = SUM_W'(ded_ret[charge_gvc_q]) + SUM_W'(shared_q) + SUM_W'(ret_to_shared);
  assign crd_owed = (ded_q[crd_gvc] < DED_W'(vc_reserve(
      int'(crd_gvc)
  ))) || charged_q[crd_gvc] != '0;

  `CSW_ASSERT(ChargeCovered, charge_valid_q |-> charge_space >= SUM_W'(charge_flits_q))
  `CSW_ASSERT(ReturnOwed, crd_q.valid |-> crd_owed)
  `CSW_ASSERT(CreditVcInRange, crd_q.valid |-> int'(crd_q.vc) < VCS_PER_CLASS)
  logic [  GVC_W-1:0] gnt_gvc;
  logic [NUM_VCS-1:0] gnt_hot;

  assign gnt_gvc = GVC_W'(int'(gnt_cls) * VCS_PER_CLASS + int'(gnt_vc));

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      gnt_hot[v] = gnt_gvc == GVC_W'(v);
    end
  end

  `CSW_ASSERT(OneCandidate, gnt_valid_i == (cand_gnt_i != '0) && $onehot0(cand_gnt_i))
  `CSW_ASSERT(GrantVcInRange, gnt_valid_i |-> int'(gnt_vc) < VCS_PER_CLASS)
  `CSW_ASSERT(GrantFitsClass, gnt_valid_i |-> int'(gnt_len) + 1 <= vc_max_msg(int'(gnt_gvc)))
  `CSW_ASSERT(GrantHasRoom, gnt_valid_i |-> (gnt_hot & room_q) != '0)
  `CSW_ASSERT(LongGrantBusy, gnt_valid_i && gnt_len != '0 |=> !gnt_valid_i)

endmodule
