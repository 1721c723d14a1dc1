// First stage of the multistage fabric: allocator and crossbar of one input
// element, whose input buffers are the ingress queues of its eight ports
//
// Any of the eight element outputs (paths) reaches every egress port, so the
// path is chosen here at grant time. Each input first picks one head per
// class, round robin over its egress ports among heads that can go anywhere,
// and that head requests every path it may take: a pinned head only its own
// path, an unpinned one every unfenced path whose registered credit is above
// the threshold (every unfenced path when none is). The rest is the element
// allocator: inputs offer one path each, outputs grant by class, a pair
// offers its aged classes in turns, and an aged (input, path) pair that is
// not granted reserves both. The grant leaves from registers a cycle after
// the decision, so in that cycle the granted queue's second message stands
// in for its head, and the grant says whether the head flit may leave in the
// cycle it arrives (fast), as in csw_alloc.
`include "csw_assert.svh"

module csw_fab_first
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned NUM_MIDDLE = 4,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 256,
    // Flits in each middle-element input buffer
    parameter int unsigned BUF_DEPTH = EBUF_DEPTH,
    // Shared flits of those buffers that requests leave free
    parameter int unsigned REQ_KEEP = 16,
    // A path is preferred while it holds at least this many free flits
    parameter int unsigned CREDIT_THRESHOLD = 16,
    // Flits one (class, egress port) queue of a middle-element buffer may
    // hold, and the queues of one egress port together
    parameter int unsigned QUEUE_CAP = 12,
    parameter int unsigned OUTPUT_CAP = 20,
    localparam int unsigned NUM_IN = 8,
    localparam int unsigned EGR_W = $clog2(NUM_PORTS)
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic          [NUM_MIDDLE-1:0] fence_i,
    // Class weights of the egress, for the order of classes on each path
    input  class_weight_t                  class_weight_i,
    // Ingress queue heads and their grants
    input  alloc_req_t                     req_i         [   NUM_IN][NUM_CLASSES][NUM_PORTS],
    output alloc_gnt_t                     gnt_o         [   NUM_IN],
    output logic                           gnt_voq_o     [   NUM_IN][NUM_CLASSES][NUM_PORTS],
    // Ingress read streams
    input  fab_meta_t                      in_meta_i     [   NUM_IN],
    input  logic          [    FLIT_W-1:0] in_data_i     [   NUM_IN],
    // Paths toward the middle elements
    output fab_meta_t                      out_meta_o    [NUM_PATHS],
    output logic          [    FLIT_W-1:0] out_data_o    [NUM_PATHS],
    input  buf_crd_t                       buf_crd_i     [NUM_PATHS],
    input  logic          [     EGR_W-1:0] buf_crd_dest_i[NUM_PATHS],
    // No flit of this element is on its way through the path
    output logic          [ NUM_PATHS-1:0] path_idle_o
);

  localparam int unsigned OCC_W = $clog2(BUF_DEPTH + 1);

  localparam int unsigned NUM_REQ_LEVELS = 2;
  localparam int unsigned REQ_AGED = 0;
  localparam int unsigned REQ_ANY = 1;

  localparam int unsigned NUM_LEVELS = 1 + NUM_CLASSES;
  localparam int unsigned LVL_AGED = 0;
  localparam int unsigned LVL_CLASS = 1;

  // Path credits and class order
  logic [NUM_PATHS-1:0][NUM_CLASSES-1:0][VCS_PER_CLASS-1:0] room;
  logic [NUM_PATHS-1:0][NUM_CLASSES-1:0][NUM_CLASSES-1:0] class_over;
  logic [NUM_PATHS-1:0][NUM_CLASSES-1:0] room_any;
  logic [NUM_PATHS-1:0][NUM_CLASSES-1:0][VC_W-1:0] low_vc;
  logic [NUM_PATHS-1:0] out_granted;
  logic [NUM_PATHS-1:0][LEN_W-1:0] out_len;
  cls_e out_cls[NUM_PATHS];
  logic [NUM_PATHS-1:0][NUM_IN-1:0] out_gnt;
  logic [NUM_IN-1:0][LEN_W-1:0] in_len;
  logic [NUM_IN-1:0][VC_W-1:0] in_vc;
  logic [NUM_IN-1:0][CLS_W-1:0] in_cls;

  // What each input would send on each path if granted there
  cls_e cand_cls[NUM_PATHS][NUM_IN];
  logic [VC_W-1:0] cand_vc[NUM_PATHS][NUM_IN];
  logic [LEN_W-1:0] cand_len[NUM_PATHS][NUM_IN];
  logic [NUM_PATHS-1:0][NUM_IN-1:0] cand_aged;

  for (genvar o = 0; o < NUM_PATHS; o++) begin : g_credit
    csw_alloc_credit #(
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .DEPTH        (BUF_DEPTH),
        .NUM_CAND     (NUM_IN),
        .REQ_KEEP     (REQ_KEEP)
    ) u_credit (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .crd_i       (buf_crd_i[o]),
        .gnt_valid_i (out_granted[o]),
        .cand_gnt_i  (out_gnt[o]),
        .cand_cls_i  (cand_cls[o]),
        .cand_vc_i   (cand_vc[o]),
        .cand_len_i  (cand_len[o]),
        .cand_aged_i (cand_aged[o]),
        .weight_i    (class_weight_i),
        .room_o      (room[o]),
        .room_any_o  (room_any[o]),
        .low_vc_o    (low_vc[o]),
        .class_over_o(class_over[o])
    );
  end

  // Credits from the middle elements, registered where they enter, so that
  // the cap counters and the owed counts work from registers. The room flags
  // register buf_crd_i on their own. Both counts see a credit a cycle later,
  // which keeps them high for that cycle and never lets a cap or the
  // threshold open early.
  buf_crd_t crd_q[NUM_PATHS];
  logic [NUM_PATHS-1:0][EGR_W-1:0] crd_dest_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        crd_q[o] <= '0;
      end
      crd_dest_q <= '0;
    end else begin
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        crd_q[o]      <= buf_crd_i[o];
        crd_dest_q[o] <= buf_crd_dest_i[o];
      end
    end
  end

  // Queue caps of the middle-element buffers, which queue by (class, egress
  // port), with the class shares of every path
  logic [NUM_PATHS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] queue_open;
  logic [NUM_PATHS-1:0][EGR_W-1:0] out_egress;
  localparam int unsigned SHARE_SETS = 2 ** (NUM_CLASSES - 1);
  localparam int unsigned SHARE_W = $clog2(QUEUE_CAP + 1);

  logic [NUM_CLASSES-1:0][SHARE_SETS-1:0][SHARE_W-1:0] queue_share;

  csw_fab_share #(
      .CAP    (QUEUE_CAP),
      .OUT_CAP(OUTPUT_CAP)
  ) u_share (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .weight_i(class_weight_i),
      .share_o (queue_share)
  );

  // Classes with a head waiting for each egress port at any input, which
  // count toward the class shares of every path
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] head_waiting_d, head_waiting_q;

  always_comb begin
    head_waiting_d = '0;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned e = 0; e < NUM_PORTS; e++) begin
          head_waiting_d[c][e] |= req_i[i][c][e].valid;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_waiting_q <= '0;
    end else begin
      head_waiting_q <= head_waiting_d;
    end
  end

  for (genvar o = 0; o < NUM_PATHS; o++) begin : g_cap
    csw_fab_cap #(
        .DEPTH  (BUF_DEPTH),
        .CAP    (QUEUE_CAP),
        .OUT_CAP(OUTPUT_CAP),
        .NUM_OUT(NUM_PORTS)
    ) u_cap (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .gnt_valid_i(out_granted[o]),
        .gnt_cls_i  (out_cls[o]),
        .gnt_out_i  (out_egress[o]),
        .gnt_len_i  (out_len[o]),
        .crd_i      (crd_q[o]),
        .crd_out_i  (crd_dest_q[o]),
        .waiting_i  (head_waiting_q),
        .share_i    (queue_share),
        .open_o     (queue_open[o])
    );
  end

  // Flits owed by each path, and the registered threshold flags. A grant is
  // counted a cycle late, from a register, to keep the adder off the grant
  // path.
  logic [NUM_PATHS-1:0] charge_q;
  logic [NUM_PATHS-1:0][LEN_W-1:0] charge_len_q;
  logic [NUM_PATHS-1:0][OCC_W-1:0] owed_q, owed_d;
  logic [NUM_PATHS-1:0] above_q, above_d;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      owed_d[o] = owed_q[o] - OCC_W'(crd_q[o].valid);
      if (charge_q[o]) begin
        owed_d[o] += OCC_W'(charge_len_q[o]) + OCC_W'(1);
      end
      above_d[o] = owed_d[o] <= OCC_W'(BUF_DEPTH - CREDIT_THRESHOLD);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= '0;
      charge_len_q <= '0;
      owed_q <= '0;
      above_q <= '1;
    end else begin
      charge_q <= out_granted;
      charge_len_q <= out_len;
      owed_q <= owed_d;
      above_q <= above_d;
    end
  end

  // Paths an unpinned head may take. The fence is registered here, and the
  // choice too, to keep the threshold fallback out of the grant path. The
  // choice is masked again with the open paths so that a path is closed from
  // the fence's first cycle.
  logic [NUM_PATHS-1:0] path_open_d, path_open_q;
  logic [NUM_PATHS-1:0] path_preferred, path_choice_d, path_choice_q, path_choice;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      path_open_d[o] = !fence_i[o%NUM_MIDDLE];
    end
    path_preferred = path_open_q & above_q;
    path_choice_d = (path_preferred != '0) ? path_preferred : path_open_q;
    path_choice = path_choice_q & path_open_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_open_q   <= '1;
      path_choice_q <= '1;
    end else begin
      path_open_q   <= path_open_d;
      path_choice_q <= path_choice_d;
    end
  end

  // Busy windows, as in the flat allocator
  logic [NUM_IN-1:0] in_busy_q;
  logic [NUM_PATHS-1:0] out_busy_q;

  // Pairs kept off their input or path by another pair's reservation
  logic [NUM_IN-1:0][NUM_PATHS-1:0] held;

  // Grant register, and the queue each input pops in this cycle. That head is
  // still offered, so the queue's second message stands in for it.
  alloc_gnt_t gnt_q[NUM_IN];
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] popping;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned e = 0; e < NUM_PORTS; e++) begin
          popping[i][c][e] = gnt_q[i].valid && gnt_q[i].cls == cls_e'(c) &&
              gnt_q[i].port == PORT_W'(e);
        end
      end
    end
  end

  // Paths each head can take in this cycle. The aged heads of each input
  // also give their paths, and those where one has room busy or not, for the
  // reservations. An aged unpinned head may take every unfenced path, above
  // the credit threshold or not, so that a path it reserves stays open to it.
  // It gives only the paths below its caps, because an input whose head can
  // go nowhere would otherwise reserve one busy path after another. A head
  // that pops in this cycle is not aged for them. The pick still sees it as
  // it is: a pick is only a choice of queue, and every offer is checked
  // again in its own cycle, so we keep the pop off the pick's arbiters.
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0][NUM_PATHS-1:0] head_open, head_paths;
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] head_ready, head_aged;
  logic [NUM_IN-1:0][NUM_PATHS-1:0] aged_head, aged_room;

  always_comb begin
    aged_head = '0;
    aged_room = '0;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned e = 0; e < NUM_PORTS; e++) begin
          logic [NUM_PATHS-1:0] vc_room, may_take, allowed;
          for (int unsigned o = 0; o < NUM_PATHS; o++) begin
            vc_room[o] = head_room(
              req_i[i][c][e].ordered,
              req_i[i][c][e].vc,
              room_any[o][c],
              MAX_VCS_PER_CLASS'(room[o][c])
            );
          end
          if (req_i[i][c][e].pinned) begin
            may_take = path_open_q & (NUM_PATHS'(1) << req_i[i][c][e].path);
          end else if (req_i[i][c][e].aged) begin
            may_take = path_open_q;
          end else begin
            may_take = path_choice;
          end
          allowed = may_take;
          for (int unsigned o = 0; o < NUM_PATHS; o++) begin
            allowed[o] &= queue_open[o][c][e];
          end
          head_open[i][c][e]  = allowed & vc_room;
          head_paths[i][c][e] = head_open[i][c][e] & ~out_busy_q & ~held[i];
          head_ready[i][c][e] = req_i[i][c][e].valid && head_paths[i][c][e] != '0;
          head_aged[i][c][e]  = head_ready[i][c][e] && req_i[i][c][e].aged;
          if (req_i[i][c][e].valid && req_i[i][c][e].aged && !popping[i][c][e]) begin
            aged_head[i] |= req_i[i][c][e].pinned ? may_take : allowed;
            aged_room[i] |= allowed & vc_room;
          end
        end
      end
    end
  end

  // Reservations of aged (input, path) pairs, as in the flat allocator. The
  // hold masks the heads' paths before the pick, so a reserving input picks a
  // head for its reserved path.
  csw_alloc_reserve #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_PATHS)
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

  // One head per (input, class). The pick is registered, which keeps the
  // round robin over up to 32 egress ports out of the grant path, so a head
  // that finds its queue empty is offered in the cycle after it arrives. A
  // pick stays on its head until the head is granted or can take no path,
  // and an aged head takes over from one that is not aged. The next pick is
  // round robin from the egress port after the current one.
  logic [NUM_IN-1:0][NUM_CLASSES-1:0] pick_valid_q, pick_valid_d;
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] pick_onehot_q, pick_onehot_d;
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][EGR_W-1:0] pick_idx_q, pick_idx_d;
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][EGR_W-1:0] pick_idx;
  logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_PATHS-1:0] pick_paths;
  logic [NUM_IN-1:0][NUM_CLASSES-1:0] pick_aged;
  alloc_req_t pick_head[NUM_IN][NUM_CLASSES];
  logic [NUM_IN-1:0] in_granted;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_pick_in
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_pick_cls
      logic [NUM_REQ_LEVELS-1:0][NUM_PORTS-1:0] next_req, next_sel;
      logic [NUM_REQ_LEVELS-1:0][EGR_W-1:0] next_idx;
      logic [NUM_REQ_LEVELS-1:0] next_any;
      logic [NUM_PORTS-1:0] after;
      logic [NUM_PATHS-1:0] pick_open, head_open_sel, next_open, cap_open;
      alloc_req_t picked;
      logic ready, aged, keep, granted, take_next;

      // The picked queue pops in this cycle, from registers only
      assign take_next = gnt_q[i].valid && gnt_q[i].cls == cls_e'(c) &&
          gnt_q[i].port == PORT_W'(pick_idx_q[i][c]);

      // Offer of this cycle. The busy and hold masks are applied after the
      // select of the picked head, so their fan-out to every head stays off
      // the grant path. The paths of a second are formed after the select,
      // beside the head's, so the choice between them is the last gate.
      always_comb begin
        picked = '0;
        head_open_sel = '0;
        for (int unsigned o = 0; o < NUM_PATHS; o++) begin
          cap_open[o] = (pick_onehot_q[i][c] & queue_open[o][c]) != '0;
        end
        for (int unsigned e = 0; e < NUM_PORTS; e++) begin
          picked |= pick_onehot_q[i][c][e] ? req_i[i][c][e] : '0;
          head_open_sel |= pick_onehot_q[i][c][e] ? head_open[i][c][e] : '0;
        end

        // Second message in place of the popped head. One of the head's own
        // domain goes where the head's grant went.
        pick_head[i][c] = picked;
        if (take_next) begin
          pick_head[i][c].valid = picked.next_valid;
          pick_head[i][c].aged = 1'b0;
          pick_head[i][c].ordered = picked.next_ordered;
          pick_head[i][c].vc = picked.next_vc;
          pick_head[i][c].len = picked.next_len;
          pick_head[i][c].pinned = picked.next_same || picked.next_pinned;
          pick_head[i][c].path = picked.next_same ? gnt_q[i].path : picked.next_path;
        end
        for (int unsigned o = 0; o < NUM_PATHS; o++) begin
          next_open[o] = cap_open[o] && head_room(picked.next_ordered, picked.next_vc,
                                                  room_any[o][c], MAX_VCS_PER_CLASS'(room[o][c]));
        end
        if (pick_head[i][c].pinned) begin
          next_open &= path_open_q & (NUM_PATHS'(1) << pick_head[i][c].path);
        end else begin
          next_open &= path_choice;
        end
        pick_open = take_next ? next_open : head_open_sel;

        pick_paths[i][c] = pick_open & ~out_busy_q & ~held[i];
        ready = pick_valid_q[i][c] && pick_head[i][c].valid && pick_paths[i][c] != '0;
        aged = ready && pick_head[i][c].aged;
        if (!ready || in_busy_q[i]) begin
          pick_paths[i][c] = '0;
        end
      end

      assign pick_aged[i][c] = aged && pick_valid_q[i][c];
      assign pick_idx[i][c]  = pick_idx_q[i][c];

      // Next pick, round robin after the current one: requests after it in
      // the low half, all requests in the high half
      always_comb begin
        for (int unsigned e = 0; e < NUM_PORTS; e++) begin
          after[e] = EGR_W'(e) > pick_idx_q[i][c];
        end
      end

      assign next_req[REQ_AGED] = head_aged[i][c];
      assign next_req[REQ_ANY]  = head_ready[i][c];

      for (genvar l = 0; l < NUM_REQ_LEVELS; l++) begin : g_level
        logic [2*NUM_PORTS-1:0] wide_req, wide_gnt;
        logic [EGR_W:0] wide_idx;

        assign wide_req = {next_req[l], next_req[l] & after};

        csw_prio_arb #(
            .N(2 * NUM_PORTS)
        ) u_pick (
            .req_i(wide_req),
            .gnt_o(wide_gnt),
            .idx_o(wide_idx),
            .any_o(next_any[l])
        );

        assign next_sel[l] = wide_gnt[NUM_PORTS-1:0] | wide_gnt[2*NUM_PORTS-1:NUM_PORTS];
        assign next_idx[l] = wide_idx[EGR_W-1:0];

        logic unused_wide_idx;
        assign unused_wide_idx = wide_idx[EGR_W];
      end

      // Keep the pick until it is granted or can take no path
      assign keep = ready && (aged || !next_any[REQ_AGED]);
      assign granted = in_granted[i] && in_cls[i] == CLS_W'(c);

      always_comb begin
        pick_valid_d[i][c]  = pick_valid_q[i][c];
        pick_onehot_d[i][c] = pick_onehot_q[i][c];
        pick_idx_d[i][c]    = pick_idx_q[i][c];
        if (!keep || granted) begin
          pick_valid_d[i][c] = next_any[REQ_ANY];
          if (next_any[REQ_AGED]) begin
            pick_onehot_d[i][c] = next_sel[REQ_AGED];
            pick_idx_d[i][c]    = next_idx[REQ_AGED];
          end else if (next_any[REQ_ANY]) begin
            pick_onehot_d[i][c] = next_sel[REQ_ANY];
            pick_idx_d[i][c]    = next_idx[REQ_ANY];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q  <= '0;
      pick_onehot_q <= '0;
      pick_idx_q    <= '0;
    end else begin
      pick_valid_q  <= pick_valid_d;
      pick_onehot_q <= pick_onehot_d;
      pick_idx_q    <= pick_idx_d;
    end
  end

  // Aged classes of a pair take turns, as in csw_alloc: an aged grant goes to
  // the first aged class after the one the pair last granted aged
  logic [NUM_IN-1:0][NUM_PATHS-1:0][CLS_W-1:0] pair_cls;
  logic [NUM_IN-1:0][NUM_PATHS-1:0][NUM_CLASSES-1:0] pair_aged_cls;
  logic [NUM_IN-1:0][NUM_PATHS-1:0][CLS_W-1:0] aged_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_last_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        for (int unsigned o = 0; o < NUM_PATHS; o++) begin
          if (out_gnt[o][i] && pair_aged_cls[i][o] != '0) begin
            aged_last_q[i][o] <= pair_cls[i][o];
          end
        end
      end
    end
  end

  // Class and level of each (input, path) pair
  logic [NUM_IN-1:0][NUM_PATHS-1:0][NUM_LEVELS-1:0] pair_level;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        logic [NUM_CLASSES-1:0] elig, elig_aged, pick_from;
        logic [2*NUM_CLASSES-1:0] aged_wide;
        logic [CLS_W-1:0] aged_cls, plain_cls;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          elig[c] = pick_paths[i][c][o];
          elig_aged[c] = elig[c] && pick_aged[i][c];
          aged_wide[c] = elig_aged[c] && CLS_W'(c) > aged_last_q[i][o];
          aged_wide[NUM_CLASSES+c] = elig_aged[c];
        end
        aged_cls = '0;
        for (int k = 2 * NUM_CLASSES - 1; k >= 0; k--) begin
          if (aged_wide[k]) begin
            aged_cls = CLS_W'(k % NUM_CLASSES);
          end
        end
        pick_from = elig;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned k = 0; k < NUM_CLASSES; k++) begin
            if (elig[k] && class_over[o][k][c]) begin
              pick_from[c] = 1'b0;
            end
          end
        end
        plain_cls = '0;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (pick_from[c]) begin
            plain_cls = CLS_W'(c);
          end
        end
        pair_aged_cls[i][o] = elig_aged;
        pair_cls[i][o] = (elig_aged != '0) ? aged_cls : plain_cls;
        pair_level[i][o] = '0;
        if (elig_aged != '0) begin
          pair_level[i][o][LVL_AGED] = 1'b1;
        end else if (elig != '0) begin
          pair_level[i][o][LVL_CLASS+int'(pair_cls[i][o])] = 1'b1;
        end
      end
    end
  end

  // Candidates for the path credits. A grant on path o goes to an input that
  // requested o, so its class and level are the pair's and its VC comes from
  // o's flags. Taking them from the pair rather than from the request stage
  // keeps the request stage off the path into the room flags.
  always_comb begin
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        cand_cls[o][i] = cls_e'(pair_cls[i][o]);
        cand_vc[o][i] = pick_head[i][pair_cls[i][o]].ordered ? pick_head[i][pair_cls[i][o]].vc :
                        low_vc[o][pair_cls[i][o]];
        cand_len[o][i] = pick_head[i][pair_cls[i][o]].len;
        cand_aged[o][i] = pair_aged_cls[i][o] != '0;
      end
    end
  end

  // Request and grant stages, one path per input. A path takes aged heads
  // first, then the classes in the order of its deficit round robin.
  logic [NUM_PATHS-1:0][NUM_LEVELS-1:0][NUM_LEVELS-1:0] level_over;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      level_over[o] = '0;
      for (int unsigned l = LVL_CLASS; l < NUM_LEVELS; l++) begin
        level_over[o][LVL_AGED][l] = 1'b1;
        for (int unsigned k = LVL_CLASS; k < NUM_LEVELS; k++) begin
          level_over[o][k][l] = class_over[o][k-LVL_CLASS][l-LVL_CLASS];
        end
      end
    end
  end

  logic [NUM_IN-1:0][NUM_PATHS-1:0] req_sel;
  logic [NUM_IN-1:0][PATH_W-1:0] req_idx;
  csw_alloc_match #(
      .NUM_IN    (NUM_IN),
      .NUM_OUT   (NUM_PATHS),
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

  // Grants to the inputs
  alloc_req_t in_head[NUM_IN];
  alloc_gnt_t gnt[NUM_IN];
  logic [NUM_IN-1:0] in_fast;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      logic [CLS_W-1:0] cls;
      cls = '0;
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        cls |= req_sel[i][o] ? pair_cls[i][o] : '0;
      end
      in_head[i] = pick_head[i][cls];
      in_cls[i] = cls;
      in_len[i] = in_head[i].len;
      in_vc[i] = in_head[i].ordered ? in_head[i].vc : low_vc[req_idx[i]][cls];
      gnt[i].valid = in_granted[i];
      gnt[i].port = PORT_W'(pick_idx[i][cls]);
      gnt[i].cls = cls_e'(cls);
      gnt[i].vc = in_vc[i];
      gnt[i].path = req_idx[i];
      gnt[i].fast = in_granted[i] && in_fast[i];
    end
  end

  // Length, class and middle-element output of each path's grant
  always_comb begin
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      logic [CLS_W-1:0] cls;
      logic [EGR_W-1:0] egress;
      out_len[o] = '0;
      cls = '0;
      egress = '0;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        out_len[o] |= out_gnt[o][i] ? cand_len[o][i] : '0;
        cls |= out_gnt[o][i] ? pair_cls[i][o] : '0;
        egress |= out_gnt[o][i] ? pick_idx[i][pair_cls[i][o]] : '0;
      end
      out_cls[o] = cls_e'(cls);
      out_egress[o] = egress;
    end
  end

  // Busy windows. A message of len+1 flits granted in cycle g keeps its input
  // and path busy in cycles g+1 to g+len.
  logic [NUM_IN-1:0][LEN_W-1:0] in_left_q, in_left_d;
  logic [NUM_PATHS-1:0][LEN_W-1:0] out_left_q, out_left_d;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      if (in_granted[i]) begin
        in_left_d[i] = in_len[i];
      end else begin
        in_left_d[i] = (in_left_q[i] != '0) ? in_left_q[i] - LEN_W'(1) : '0;
      end
    end
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      if (out_granted[o]) begin
        out_left_d[o] = out_len[o];
      end else begin
        out_left_d[o] = (out_left_q[o] != '0) ? out_left_q[o] - LEN_W'(1) : '0;
      end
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
      out_left_q <= out_left_d;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        in_busy_q[i] <= in_left_d[i] != '0;
      end
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        out_busy_q[o] <= out_left_d[o] != '0;
      end
    end
  end

  // Registered grant. An input or path that had a message in the previous
  // cycle (granted, or busy with one) may still have a flit of it in the
  // cycle the grant arrives, if that message left a cycle after its grant.
  // Its new message then starts a cycle after the grant arrives; otherwise
  // the head flit may leave in the arrival cycle (fast).
  logic [NUM_IN-1:0] in_act_q;
  logic [NUM_PATHS-1:0] out_act_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_act_q  <= '0;
      out_act_q <= '0;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        gnt_q[i] <= '0;
      end
    end else begin
      in_act_q  <= in_granted | in_busy_q;
      out_act_q <= out_granted | out_busy_q;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        gnt_q[i] <= gnt[i];
      end
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_fast
    assign in_fast[i] = !in_act_q[i] && (req_sel[i] & out_act_q) == '0;
  end

  assign gnt_o = gnt_q;

  // Granted queue, one-hot, from a register copy of its own, so that the
  // ingresses pop and select their heads without a decode of the grant
  (* dont_touch = "true" *) logic [NUM_IN-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] gnt_voq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_voq_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          gnt_voq_q[i][c] <= (in_granted[i] && in_cls[i] == CLS_W'(c)) ? pick_onehot_q[i][c] : '0;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned e = 0; e < NUM_PORTS; e++) begin
          gnt_voq_o[i][c][e] = gnt_voq_q[i][c][e];
        end
      end
    end
  end

  // Crossbar. A header arrives in the cycle its grant arrives, if that grant
  // is fast, or in the cycle after, and the rest of the message follows on
  // the header's path. A grant that is not fast comes a cycle after another
  // grant of its input at the earliest, so the previous grant's path is kept.
  logic [NUM_IN-1:0][PATH_W-1:0] route_q, last_path_q, route;
  logic [NUM_PATHS-1:0][NUM_IN-1:0] sel;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      route[i] = route_q[i];
      if (in_meta_i[i].head) begin
        route[i] = gnt_q[i].fast ? gnt_q[i].path : last_path_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_q <= '0;
      last_path_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        if (in_meta_i[i].valid) begin
          route_q[i] <= route[i];
        end
        if (gnt_q[i].valid) begin
          last_path_q[i] <= gnt_q[i].path;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        sel[o][i] = in_meta_i[i].valid && route[i] == PATH_W'(o);
      end
    end
  end

  csw_xbar_reg #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_PATHS),
      .FLIT_W (FLIT_W)
  ) u_xbar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (sel),
      .in_meta_i (in_meta_i),
      .in_data_i (in_data_i),
      .out_meta_o(out_meta_o),
      .out_data_o(out_data_o)
  );

  // Idle paths, registered so that the fence status reads no grant logic.
  // The flag shows the cycle before.
  logic [NUM_PATHS-1:0] path_idle_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      path_idle_q <= '1;
    end else begin
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        path_idle_q[o] <= owed_q[o] == '0 && !charge_q[o] && !out_granted[o];
      end
    end
  end

  assign path_idle_o = path_idle_q;

  for (genvar o = 0; o < NUM_PATHS; o++) begin : g_path
    `CSW_ASSERT(OwedInRange, owed_q[o] <= OCC_W'(BUF_DEPTH))
    `CSW_ASSERT(NoGrantIntoFence, out_granted[o] |-> path_open_q[o])
    `CSW_ASSERT(NoCreditUnowed, crd_q[o].valid |-> owed_q[o] != '0)
  end

  // Grants that arrived in the cycle before, kept in a register of our own
  // because Verilator gives a $past inside a generate loop one register for
  // all iterations
`ifndef SYNTHESIS
  logic [NUM_IN-1:0] arrived_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        arrived_q[i] <= gnt_q[i].valid;
      end
    end
  end
`endif

  // Checks
  for (genvar i = 0; i < NUM_IN; i++) begin : g_voq_check
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      for (genvar e = 0; e < NUM_PORTS; e++) begin : g_egr
        `CSW_ASSERT(VoqIsGrant,
                    gnt_voq_q[i][c][e] == (gnt_q[i].valid && gnt_q[i].cls == cls_e'(c) &&
                                           gnt_q[i].port == PORT_W'(e)))
      end
    end
  end

  `CSW_ASSERT_INIT(
      ParamCheck,
      (NUM_PORTS == 16 || NUM_PORTS == 32) && NUM_MIDDLE == NUM_PORTS / 8 && CREDIT_THRESHOLD < BUF_DEPTH)

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    `CSW_ASSERT(PinnedGrantOnPin,
                gnt[i].valid && in_head[i].pinned |-> gnt[i].path == in_head[i].path)
    `CSW_ASSERT(OrderedKeepsVc, gnt[i].valid && in_head[i].ordered |-> gnt[i].vc == in_head[i].vc)
    `CSW_ASSERT(GrantedHeadValid, gnt[i].valid |-> in_head[i].valid)
    `CSW_ASSERT(RegrantTakesSecond,
                gnt[i].valid && gnt_q[i].valid && gnt[i].port == gnt_q[i].port &&
                gnt[i].cls == gnt_q[i].cls |-> req_i[i][gnt[i].cls][gnt[i].port[EGR_W-1:0]].next_valid)
    `CSW_ASSERT(StreamFollowsGrant,
                in_meta_i[i].valid && in_meta_i[i].head |-> arrived_q[i] || gnt_q[i].fast)
  end

  // Head fields that only the checks read
  logic unused_head;

  always_comb begin
    unused_head = 1'b0;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      unused_head ^= ^{in_head[i].valid, in_head[i].aged, in_head[i].pinned, in_head[i].path};
    end
  end

endmodule
