// Separable switch allocator with one request and one grant stage per cycle
//
// Every input requests one output in round-robin order, preferring outputs
// where it has an aged head. Every output grants one of its requesters, aged
// heads first, then the classes in the order of the output's deficit round
// robin with the class weights, in round-robin order within the class, so
// every grant is taken. A pair with heads of several classes offers the one
// that comes first in that order, and a pair with aged heads of several
// classes offers them in turns. A granted message keeps its input and output
// busy until its last flit has crossed, and is charged against the
// egress-buffer credits of its output VC. An aged pair that is not granted
// reserves its input and output, which then take no message of another pair
// until it is granted. With GNT_REG the grant leaves from registers a cycle
// later, with its queue one-hot beside it, the granted queue's second message
// stands in for its head in that cycle, and the grant says whether the head
// flit may leave in the cycle it arrives (fast).
`include "csw_assert.svh"

module csw_alloc
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN = 16,
    parameter int unsigned NUM_OUT = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    // Flits in each output's downstream buffer, and the shared flits of it
    // that requests leave to the other classes
    parameter int unsigned BUF_DEPTH = EBUF_DEPTH,
    parameter int unsigned BUF_REQ_KEEP = 16,
    // Grant from registers, in the cycle after the one that decided it. The
    // flat fabric sets it; the fabric elements keep the same-cycle grant.
    parameter bit GNT_REG = 1'b0
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  alloc_req_t    req_i         [ NUM_IN][NUM_CLASSES][NUM_OUT],
    output alloc_gnt_t    gnt_o         [ NUM_IN],
    // Queue (class, output) of each grant, one-hot, beside gnt_o
    output logic          gnt_voq_o     [ NUM_IN][NUM_CLASSES][NUM_OUT],
    input  buf_crd_t      buf_crd_i     [NUM_OUT],
    // Class weights of the egress, in flits per round
    input  class_weight_t class_weight_i
);

  localparam int unsigned OUT_W = $clog2(NUM_OUT > 1 ? NUM_OUT : 2);

  // Output grant levels: the aged level, then one per class
  localparam int unsigned NUM_LEVELS = 1 + NUM_CLASSES;
  localparam int unsigned LVL_AGED = 0;
  localparam int unsigned LVL_CLASS = 1;

  // First class after last among those set in cands, wrapping round
  function automatic logic [CLS_W-1:0] aged_turn(logic [NUM_CLASSES-1:0] cands,
                                                 logic [CLS_W-1:0] last);
    logic [2*NUM_CLASSES-1:0] wide;
    logic [CLS_W-1:0] pick;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      wide[c] = cands[c] && CLS_W'(c) > last;
      wide[NUM_CLASSES+c] = cands[c];
    end
    pick = '0;
    for (int k = 2 * NUM_CLASSES - 1; k >= 0; k--) begin
      if (wide[k]) begin
        pick = CLS_W'(k % NUM_CLASSES);
      end
    end
    return pick;
  endfunction

  // Registered eligibility state
  logic [NUM_IN-1:0] in_busy_q;
  logic [NUM_OUT-1:0] out_busy_q;
  logic [NUM_OUT-1:0][NUM_CLASSES-1:0][VCS_PER_CLASS-1:0] room;
  logic [NUM_OUT-1:0][NUM_CLASSES-1:0] room_any;
  logic [NUM_OUT-1:0][NUM_CLASSES-1:0][VC_W-1:0] low_vc;
  logic [NUM_OUT-1:0][NUM_CLASSES-1:0][NUM_CLASSES-1:0] class_over;

  // Outputs of the request and grant stages
  logic [NUM_IN-1:0][NUM_OUT-1:0] req_sel;
  logic [NUM_IN-1:0][OUT_W-1:0] req_idx;
  logic [NUM_OUT-1:0][NUM_IN-1:0] out_gnt;
  logic [NUM_OUT-1:0] out_granted;
  logic [NUM_IN-1:0] in_granted;

  // Pairs kept off their input or output by another pair's reservation
  logic [NUM_IN-1:0][NUM_OUT-1:0] held;

  // Heads offered in this cycle. With a registered grant the head granted in
  // the previous cycle is still offered, because its input pops it only
  // now, so the queue's second message stands in for it. The second has not
  // waited at the head yet, so it is not aged. The queue to take the second
  // from has its own one-hot register, written with the grant, so the
  // substitution is a mux select from a flop rather than a decode of the
  // grant register, which also drives the long wires to the ingresses.
  alloc_req_t head[NUM_IN][NUM_CLASSES][NUM_OUT];
  (* dont_touch = "true" *) logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_OUT-1:0] take_next_q;
  alloc_gnt_t gnt_q[NUM_IN];

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned o = 0; o < NUM_OUT; o++) begin
          head[i][c][o] = req_i[i][c][o];
          if (take_next_q[i][c][o]) begin
            head[i][c][o].valid = req_i[i][c][o].next_valid;
            head[i][c][o].aged = 1'b0;
            head[i][c][o].ordered = req_i[i][c][o].next_ordered;
            head[i][c][o].vc = req_i[i][c][o].next_vc;
            head[i][c][o].len = req_i[i][c][o].next_len;
          end
        end
      end
    end
  end

  // Eligible requests, and the heads with room whatever the busy flags say.
  // The head and the second are checked side by side, and the flop of the
  // substitution picks one of the two results.
  logic [NUM_IN-1:0][NUM_OUT-1:0][NUM_CLASSES-1:0] elig;
  logic [NUM_IN-1:0][NUM_OUT-1:0][NUM_CLASSES-1:0] elig_aged;
  logic [NUM_IN-1:0][NUM_OUT-1:0][NUM_CLASSES-1:0] fits;
  logic [NUM_IN-1:0][NUM_OUT-1:0][NUM_CLASSES-1:0] fits_aged;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          logic free, head_fits, next_fits, head_aged;
          free = !in_busy_q[i] && !out_busy_q[o] && !held[i][o];
          head_fits = req_i[i][c][o].valid && head_room(
            req_i[i][c][o].ordered,
            req_i[i][c][o].vc,
            room_any[o][c],
            MAX_VCS_PER_CLASS'(room[o][c])
          );
          next_fits = req_i[i][c][o].next_valid && head_room(
            req_i[i][c][o].next_ordered,
            req_i[i][c][o].next_vc,
            room_any[o][c],
            MAX_VCS_PER_CLASS'(room[o][c])
          );
          head_aged = head_fits && req_i[i][c][o].aged;
          fits[i][o][c] = take_next_q[i][c][o] ? next_fits : head_fits;
          fits_aged[i][o][c] = !take_next_q[i][c][o] && head_aged;
          elig[i][o][c] = fits[i][o][c] && free;
          elig_aged[i][o][c] = fits_aged[i][o][c] && free;
        end
      end
    end
  end

  cls_e [NUM_IN-1:0][NUM_OUT-1:0] pair_cls;

  // Aged classes of a pair take turns: an aged grant goes to the first aged
  // class after the one the pair last granted aged. An input of a fabric
  // element carries the queues of many rx ports, and with the class number
  // deciding, their aged data and responses would keep an aged snoop or
  // request off the pair for as long as they last.
  logic [NUM_IN-1:0][NUM_OUT-1:0][CLS_W-1:0] aged_last_q, aged_last_d;

  always_comb begin
    aged_last_d = aged_last_q;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        if (out_gnt[o][i] && fits_aged[i][o] != '0) begin
          aged_last_d[i][o] = pair_cls[i][o];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_last_q <= '0;
    end else begin
      aged_last_q <= aged_last_d;
    end
  end

  // Class of each (input, output) pair: the aged classes in turns, and
  // otherwise the class that comes first in the output's order. An element
  // input carries the queues of many rx ports, so a fixed class order here
  // would decide the classes' shares of the output before its own order
  // could. A pair is granted only while its input and output are free, so
  // the class leaves the busy flags out, which keeps the turn logic off the
  // eligibility terms of the grant.
  logic [NUM_IN-1:0][NUM_OUT-1:0][ VC_W-1:0] pair_vc;
  logic [NUM_IN-1:0][NUM_OUT-1:0][LEN_W-1:0] pair_len;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        logic [NUM_CLASSES-1:0] pick_from;
        cls_e aged_cls, plain_cls;
        aged_cls  = cls_e'(aged_turn(fits_aged[i][o], aged_last_q[i][o]));
        pick_from = fits[i][o];
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned k = 0; k < NUM_CLASSES; k++) begin
            if (fits[i][o][k] && class_over[o][k][c]) begin
              pick_from[c] = 1'b0;
            end
          end
        end
        plain_cls = CLS_REQ;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (pick_from[c]) begin
            plain_cls = cls_e'(c);
          end
        end
        pair_cls[i][o] = (fits_aged[i][o] != '0) ? aged_cls : plain_cls;
        pair_vc[i][o] = head[i][pair_cls[i][o]][o].ordered ? head[i][pair_cls[i][o]][o].vc :
                        low_vc[o][pair_cls[i][o]];
        pair_len[i][o] = head[i][pair_cls[i][o]][o].len;
      end
    end
  end

  // Level of each pair at its output: the aged level, or the level of its
  // pair class
  logic [NUM_IN-1:0][NUM_OUT-1:0][NUM_LEVELS-1:0] pair_level;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        pair_level[i][o] = '0;
        if (elig_aged[i][o] != '0) begin
          pair_level[i][o][LVL_AGED] = 1'b1;
        end else if (elig[i][o] != '0) begin
          pair_level[i][o][LVL_CLASS+int'(pair_cls[i][o])] = 1'b1;
        end
      end
    end
  end

  // Order of the levels at each output: aged first, then the classes in the
  // order of the output's deficit round robin
  logic [NUM_OUT-1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0] level_over;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      level_over[o] = '0;
      for (int unsigned l = LVL_CLASS; l < NUM_LEVELS; l++) begin
        level_over[o][LVL_AGED][l] = 1'b1;
        for (int unsigned k = LVL_CLASS; k < NUM_LEVELS; k++) begin
          level_over[o][k][l] = class_over[o][k-LVL_CLASS][l-LVL_CLASS];
        end
      end
    end
  end

  // Request and grant stages
  csw_alloc_match #(
      .NUM_IN    (NUM_IN),
      .NUM_OUT   (NUM_OUT),
      .NUM_LEVELS(NUM_LEVELS)
  ) u_match (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .pair_level_i (pair_level),
      .level_over_i (level_over),
      .req_sel_o    (req_sel),
      .req_idx_o    (req_idx),
      .out_gnt_o    (out_gnt),
      .out_granted_o(out_granted),
      .in_granted_o (in_granted)
  );

  // Grants to the inputs. Port, class and VC follow from the request alone,
  // so they settle while the grant stage is still working.
  logic [NUM_IN-1:0][LEN_W-1:0] in_len;
  alloc_gnt_t gnt[NUM_IN];
  logic [NUM_IN-1:0] in_fast;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      logic [CLS_W-1:0] cls;
      logic [ VC_W-1:0] vc;
      logic [LEN_W-1:0] len;
      cls = '0;
      vc  = '0;
      len = '0;
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        cls |= req_sel[i][o] ? pair_cls[i][o] : '0;
        vc |= req_sel[i][o] ? pair_vc[i][o] : '0;
        len |= req_sel[i][o] ? pair_len[i][o] : '0;
      end
      gnt[i].valid = in_granted[i];
      gnt[i].port = PORT_W'(req_idx[i]);
      gnt[i].cls = cls_e'(cls);
      gnt[i].vc = vc;
      gnt[i].path = '0;
      gnt[i].fast = in_fast[i];
      in_len[i] = len;
    end
  end

  // Length of each output's grant
  logic [NUM_OUT-1:0][LEN_W-1:0] out_len;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      out_len[o] = '0;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        out_len[o] |= out_gnt[o][i] ? pair_len[i][o] : '0;
      end
    end
  end

  // Egress-buffer credits
  for (genvar o = 0; o < NUM_OUT; o++) begin : g_credit
    // Every input is a candidate, with its pair's class, VC, length and
    // level, so that the room flags and the order need only the grant as a
    // select. A granted pair is free, so its level is aged exactly when it
    // has an aged head with room.
    cls_e cand_cls[NUM_IN];
    logic [VC_W-1:0] cand_vc[NUM_IN];
    logic [LEN_W-1:0] cand_len[NUM_IN];
    logic [NUM_IN-1:0] cand_aged;

    for (genvar i = 0; i < NUM_IN; i++) begin : g_cand
      assign cand_cls[i]  = pair_cls[i][o];
      assign cand_vc[i]   = pair_vc[i][o];
      assign cand_len[i]  = pair_len[i][o];
      assign cand_aged[i] = fits_aged[i][o] != '0;
    end

    csw_alloc_credit #(
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .DEPTH        (BUF_DEPTH),
        .NUM_CAND     (NUM_IN),
        .REQ_KEEP     (BUF_REQ_KEEP)
    ) u_credit (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .crd_i       (buf_crd_i[o]),
        .gnt_valid_i (out_granted[o]),
        .cand_gnt_i  (out_gnt[o]),
        .cand_cls_i  (cand_cls),
        .cand_vc_i   (cand_vc),
        .cand_len_i  (cand_len),
        .cand_aged_i (cand_aged),
        .weight_i    (class_weight_i),
        .room_o      (room[o]),
        .room_any_o  (room_any[o]),
        .low_vc_o    (low_vc[o]),
        .class_over_o(class_over[o])
    );
  end

  // Reservations of aged pairs, which bring the input and output of a
  // waiting aged pair free in the same cycle
  logic [NUM_IN-1:0][NUM_OUT-1:0] aged_head;
  logic [NUM_IN-1:0][NUM_OUT-1:0] aged_room;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        aged_head[i][o] = 1'b0;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          aged_head[i][o] |= head[i][c][o].valid && head[i][c][o].aged;
        end
        aged_room[i][o] = fits_aged[i][o] != '0;
      end
    end
  end

  csw_alloc_reserve #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_OUT)
  ) u_reserve (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .aged_head_i(aged_head),
      .aged_room_i(aged_room),
      .in_busy_i  (in_busy_q),
      .out_busy_i (out_busy_q),
      .out_gnt_i  (out_gnt),
      .held_o     (held)
  );

  // Busy windows. A message of len+1 flits granted in cycle g keeps its input
  // and output busy in cycles g+1 to g+len.
  logic [NUM_IN-1:0][LEN_W-1:0] in_left_q, in_left_d;
  logic [NUM_IN-1:0] in_busy_d;
  logic [NUM_OUT-1:0][LEN_W-1:0] out_left_q, out_left_d;
  logic [NUM_OUT-1:0] out_busy_d;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      if (in_granted[i]) begin
        in_left_d[i] = in_len[i];
      end else begin
        in_left_d[i] = (in_left_q[i] != '0) ? in_left_q[i] - LEN_W'(1) : '0;
      end
      in_busy_d[i] = in_left_d[i] != '0;
    end
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      if (out_granted[o]) begin
        out_left_d[o] = out_len[o];
      end else begin
        out_left_d[o] = (out_left_q[o] != '0) ? out_left_q[o] - LEN_W'(1) : '0;
      end
      out_busy_d[o] = out_left_d[o] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_left_q  <= '0;
      in_busy_q  <= '0;
      out_left_q <= '0;
      out_busy_q <= '0;
    end else begin
      in_left_q  <= in_left_d;
      in_busy_q  <= in_busy_d;
      out_left_q <= out_left_d;
      out_busy_q <= out_busy_d;
    end
  end

  // Registered grant. An input or output that had a message in the previous
  // cycle (granted, or busy with one) may still have a flit of it in the cycle
  // the grant arrives, if that message left a cycle after its grant. Its new
  // message then starts a cycle after the grant arrives; otherwise the head
  // flit may leave in the arrival cycle (fast).
  if (GNT_REG) begin : g_gnt_reg
    logic [NUM_IN-1:0] in_act_q;
    logic [NUM_OUT-1:0] out_act_q;
    logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_OUT-1:0] take_next_d;
    // Copy of take_next_q for the ingresses, which must stay a register of
    // its own because its wires cross the die
    (* dont_touch = "true" *) logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_OUT-1:0] gnt_voq_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_act_q <= '0;
        out_act_q <= '0;
        take_next_q <= '0;
        gnt_voq_q <= '0;
        for (int unsigned i = 0; i < NUM_IN; i++) begin
          gnt_q[i] <= '0;
        end
      end else begin
        in_act_q    <= in_granted | in_busy_q;
        out_act_q   <= out_granted | out_busy_q;
        take_next_q <= take_next_d;
        gnt_voq_q   <= take_next_d;
        for (int unsigned i = 0; i < NUM_IN; i++) begin
          gnt_q[i] <= gnt[i];
        end
      end
    end

    // Queue of each grant, one-hot
    always_comb begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned o = 0; o < NUM_OUT; o++) begin
            take_next_d[i][c][o] = out_gnt[o][i] && pair_cls[i][o] == cls_e'(c);
          end
        end
      end
    end

    for (genvar i = 0; i < NUM_IN; i++) begin : g_fast
      assign in_fast[i] = !in_act_q[i] && (req_sel[i] & out_act_q) == '0;
    end

    assign gnt_o = gnt_q;
    always_comb begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned o = 0; o < NUM_OUT; o++) begin
            gnt_voq_o[i][c][o] = gnt_voq_q[i][c][o];
          end
        end
      end
    end
  end else begin : g_gnt_comb
    logic unused_gnt_q;

    always_comb begin
      unused_gnt_q = 1'b0;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        gnt_q[i] = '0;
        unused_gnt_q ^= ^gnt_q[i];
      end
    end
    assign take_next_q = '0;
    assign in_fast     = '0;
    assign gnt_o       = gnt;

    always_comb begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned o = 0; o < NUM_OUT; o++) begin
            gnt_voq_o[i][c][o] = out_gnt[o][i] && pair_cls[i][o] == cls_e'(c);
          end
        end
      end
    end
  end

  // Checks
  `CSW_ASSERT_INIT(InputRange, NUM_IN >= 2 && NUM_IN <= MAX_PORTS)
  `CSW_ASSERT_INIT(OutputRange, NUM_OUT >= 2 && NUM_OUT <= MAX_PORTS)
  `CSW_ASSERT_INIT(VcRange, VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS)

`ifndef SYNTHESIS
  logic [NUM_OUT-1:0][NUM_IN-1:0] gnt_at_out;
  logic [NUM_IN-1:0] gnt_legal;

  // A grant must match an eligible head with room on its output VC
  always_comb begin
    gnt_at_out = '0;
    gnt_legal  = '0;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        gnt_at_out[o][i] = gnt[i].valid && gnt[i].port == PORT_W'(o);
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (gnt_at_out[o][i] && gnt[i].cls == cls_e'(c)) begin
            gnt_legal[i] = head[i][c][o].valid && !in_busy_q[i] && !out_busy_q[o] && !held[i][o] &&
                           (room[o][c] & (VCS_PER_CLASS'(1) << gnt[i].vc)) != '0 &&
                           (!head[i][c][o].ordered || head[i][c][o].vc == gnt[i].vc);
          end
        end
      end
      gnt_legal[i] |= !gnt[i].valid;
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_check
    `CSW_ASSERT(OneGrantPerOutput, $onehot0(gnt_at_out[o]))
    `CSW_ASSERT(OutputGrantSeen, (gnt_at_out[o] != '0) == out_granted[o])
    for (genvar k = 1; k <= MAX_PAYLOAD_FLITS; k++) begin : g_window
      `CSW_ASSERT(OutputBusyWindow,
                  out_granted[o] && out_len[o] == LEN_W'(k) |=> (gnt_at_out[o] == '0) [* k])
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    `CSW_ASSERT(GrantEligible, gnt_legal[i])
    `CSW_ASSERT(GrantKnown, !$isunknown(gnt[i].valid))
    for (genvar k = 1; k <= MAX_PAYLOAD_FLITS; k++) begin : g_window
      `CSW_ASSERT(InputBusyWindow, gnt[i].valid && in_len[i] == LEN_W'(k) |=> !gnt[i].valid [* k])
    end
  end

  // With a registered grant a message leaves one or two cycles after its
  // grant. Counted from the cycle after a grant, it may still have flits in
  // the next len+1 cycles. A fast grant needs none of them in the cycle after
  // it, and any grant none in the cycle after that.
  if (GNT_REG) begin : g_reg_check
    logic [ NUM_IN-1:0][LEN_W:0] in_occ_q;
    logic [NUM_OUT-1:0][LEN_W:0] out_occ_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        in_occ_q  <= '0;
        out_occ_q <= '0;
      end else begin
        for (int unsigned i = 0; i < NUM_IN; i++) begin
          in_occ_q[i] <= gnt[i].valid ? (LEN_W + 1)'(in_len[i]) + 1'b1 :
              (in_occ_q[i] != '0) ? in_occ_q[i] - 1'b1 : '0;
        end
        for (int unsigned o = 0; o < NUM_OUT; o++) begin
          out_occ_q[o] <= out_granted[o] ? (LEN_W + 1)'(out_len[o]) + 1'b1 :
              (out_occ_q[o] != '0) ? out_occ_q[o] - 1'b1 : '0;
        end
      end
    end

    for (genvar i = 0; i < NUM_IN; i++) begin : g_in
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
        for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
          `CSW_ASSERT(VoqIsGrant, gnt_voq_o[i][c][o] == take_next_q[i][c][o])
          `CSW_ASSERT(TakeNextIsGrant,
                      take_next_q[i][c][o] == (gnt_q[i].valid && gnt_q[i].cls == cls_e'(c) &&
                      gnt_q[i].port == PORT_W'(o)))
        end
      end
      `CSW_ASSERT(RegrantTakesSecond,
                  gnt[i].valid && gnt_q[i].valid && gnt[i].port == gnt_q[i].port &&
                  gnt[i].cls == gnt_q[i].cls |-> req_i[i][gnt[i].cls][gnt[i].port[OUT_W-1:0]].next_valid)
      `CSW_ASSERT(InputStreamsApart, gnt[i].valid |-> in_occ_q[i] <= (LEN_W + 1)'(!gnt[i].fast))
      `CSW_ASSERT(OutputStreamsApart,
                  gnt[i].valid |-> out_occ_q[gnt[i].port[OUT_W-1:0]] <= (LEN_W + 1)'(!gnt[i].fast))
    end
  end
`endif

endmodule
