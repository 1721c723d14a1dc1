// Virtual output queues of one ingress, one per (class, egress port)
//
// Each queue is a list of whole messages linked through the message-next
// pointers of the buffer. We keep the head and the second message of every
// queue in flops, so a grant can move the second up without any lookup and a
// queue can be granted on consecutive cycles. After a pop the new second is
// looked up in the next cycle from registers (one fix-up per pop source),
// and until then the looked-up value stands in for the second's flops. Two
// messages can be appended in one cycle: one released from the ordering wait
// queue (port 0, linked first) and one from rx (port 1).
//
// With GNT_REG the grant comes from a register and was decided on the offer
// of the previous cycle. A grant's pop then looks up the new second at once,
// and every queue offers its second beside its head, which the allocator
// takes in the cycle after it granted the head. One head that has just
// arrived is named to the buffer, which reads its first flit ahead while its
// read port is idle, so that a fast grant can send it in the cycle the grant
// arrives.
`include "csw_assert.svh"

module csw_ingress_voq
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter bit GNT_REG = 1'b1,
    // The offer carries the pins and paths of head and second, which only
    // the multistage fabric's first stage reads
    parameter bit OFFER_PINS = 1'b1,
    localparam int unsigned NUM_VOQS = NUM_CLASSES * NUM_PORTS,
    localparam int unsigned VOQ_W = $clog2(NUM_VOQS),
    localparam int unsigned NUM_APPS = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic       [              7:0] age_limit_i,
    input  logic       [             15:0] head_timeout_i,
    input  logic                           tick_i,
    // messages appended at their tail
    input  logic       [     NUM_APPS-1:0] app_valid_i,
    input  logic       [        VOQ_W-1:0] app_voq_i     [     NUM_APPS],
    input  logic       [   IBUF_PTR_W-1:0] app_slot_i    [     NUM_APPS],
    input  logic       [        LEN_W-1:0] app_len_i     [     NUM_APPS],
    input  logic       [     NUM_APPS-1:0] app_ordered_i,
    input  logic       [         VC_W-1:0] app_vc_i      [     NUM_APPS],
    input  logic       [  ORDER_IDX_W-1:0] app_entry_i   [     NUM_APPS],
    // message lists of the buffer
    input  logic       [   IBUF_PTR_W-1:0] msg_next_i    [   IBUF_DEPTH],
    input  logic       [        LEN_W-1:0] msg_len_i     [   IBUF_DEPTH],
    input  logic                           msg_ordered_i [   IBUF_DEPTH],
    input  logic       [         VC_W-1:0] msg_vc_i      [   IBUF_DEPTH],
    input  logic       [  ORDER_IDX_W-1:0] msg_entry_i   [   IBUF_DEPTH],
    output logic       [     NUM_APPS-1:0] next_we_o,
    output logic       [   IBUF_PTR_W-1:0] next_idx_o    [     NUM_APPS],
    output logic       [   IBUF_PTR_W-1:0] next_val_o    [     NUM_APPS],
    // middle-path pin of each tracker entry, now (for the checks) and in the
    // next cycle
    input  logic       [ORDER_ENTRIES-1:0] entry_pinned_i,
    input  logic       [       PATH_W-1:0] entry_path_i  [ORDER_ENTRIES],
    input  logic       [ORDER_ENTRIES-1:0] pin_next_i,
    input  logic       [       PATH_W-1:0] path_next_i   [ORDER_ENTRIES],
    // allocator
    output alloc_req_t                     alloc_req_o   [  NUM_CLASSES][NUM_PORTS],
    input  alloc_gnt_t                     alloc_gnt_i,
    input  logic       [     NUM_VOQS-1:0] gnt_voq_i,
    output logic       [   IBUF_PTR_W-1:0] gnt_slot_o,
    output logic       [        LEN_W-1:0] gnt_len_o,
    output logic                           gnt_ordered_o,
    output logic       [  ORDER_IDX_W-1:0] gnt_entry_o,
    // head whose first flit the buffer reads ahead, and the grant naming it
    output logic                           pf_valid_o,
    output logic       [   IBUF_PTR_W-1:0] pf_slot_o,
    output logic       [        LEN_W-1:0] pf_len_o,
    output logic                           gnt_pf_o,
    // head timeout
    output logic                           tmo_valid_o,
    output logic       [   IBUF_PTR_W-1:0] tmo_slot_o,
    output logic                           tmo_ordered_o,
    output logic       [  ORDER_IDX_W-1:0] tmo_entry_o,
    output logic                           busy_o
);

  localparam int unsigned AGE_W = 16;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  logic head_valid_d[NUM_VOQS], head_valid_q[NUM_VOQS];
  logic [IBUF_PTR_W-1:0] head_d[NUM_VOQS], head_q[NUM_VOQS];
  logic [LEN_W-1:0] head_len_d[NUM_VOQS], head_len_q[NUM_VOQS];
  logic head_ordered_d[NUM_VOQS], head_ordered_q[NUM_VOQS];
  logic [VC_W-1:0] head_vc_d[NUM_VOQS], head_vc_q[NUM_VOQS];
  logic [ORDER_IDX_W-1:0] head_entry_d[NUM_VOQS], head_entry_q[NUM_VOQS];
  logic second_valid_d[NUM_VOQS], second_valid_q[NUM_VOQS];
  logic [IBUF_PTR_W-1:0] second_d[NUM_VOQS], second_q[NUM_VOQS];
  logic [LEN_W-1:0] second_len_d[NUM_VOQS], second_len_q[NUM_VOQS];
  logic second_ordered_d[NUM_VOQS], second_ordered_q[NUM_VOQS];
  logic [VC_W-1:0] second_vc_d[NUM_VOQS], second_vc_q[NUM_VOQS];
  logic [ORDER_IDX_W-1:0] second_entry_d[NUM_VOQS], second_entry_q[NUM_VOQS];
  logic [IBUF_PTR_W-1:0] tail_d[NUM_VOQS], tail_q[NUM_VOQS];
  logic [AGE_W-1:0] age_d[NUM_VOQS], age_q[NUM_VOQS];
  logic timed_out_d[NUM_VOQS], timed_out_q[NUM_VOQS];
  logic aged_d[NUM_VOQS], aged_q[NUM_VOQS];
  logic [AGE_W-1:0] age_kept[NUM_VOQS];
  logic offer_valid_d[NUM_VOQS], offer_valid_q[NUM_VOQS];
  logic head_pinned_d[NUM_VOQS], head_pinned_q[NUM_VOQS];
  logic [PATH_W-1:0] head_path_d[NUM_VOQS], head_path_q[NUM_VOQS];
  logic offer_next_d[NUM_VOQS], offer_next_q[NUM_VOQS];
  logic second_pinned_d[NUM_VOQS], second_pinned_q[NUM_VOQS];
  logic [PATH_W-1:0] second_path_d[NUM_VOQS], second_path_q[NUM_VOQS];
  logic second_same_d[NUM_VOQS], second_same_q[NUM_VOQS];

  // Copies of the head and second fields that only the offer reads, so the
  // queue's own logic adds no load to the wires across the border
  (* dont_touch = "true" *) logic offer_ordered_q[NUM_VOQS];
  (* dont_touch = "true" *) logic [VC_W-1:0] offer_vc_q[NUM_VOQS];
  (* dont_touch = "true" *) logic [LEN_W-1:0] offer_len_q[NUM_VOQS];
  (* dont_touch = "true" *) logic offer_next_ordered_q[NUM_VOQS];
  (* dont_touch = "true" *) logic [VC_W-1:0] offer_next_vc_q[NUM_VOQS];
  (* dont_touch = "true" *) logic [LEN_W-1:0] offer_next_len_q[NUM_VOQS];

  // Grant decode. The allocator sends the granted queue one-hot beside the
  // grant, so the selects below are AND-OR trees from its register; the
  // index serves the compares with single registers.
  logic [VOQ_W-1:0] gnt_voq;
  assign gnt_voq = VOQ_W'(32'(alloc_gnt_i.cls) * NUM_PORTS + 32'(alloc_gnt_i.port));

  always_comb begin
    gnt_slot_o = '0;
    gnt_len_o = '0;
    gnt_ordered_o = 1'b0;
    gnt_entry_o = '0;
    for (int unsigned q = 0; q < NUM_VOQS; q++) begin
      gnt_slot_o |= gnt_voq_i[q] ? head_q[q] : '0;
      gnt_len_o |= gnt_voq_i[q] ? head_len_q[q] : '0;
      gnt_ordered_o |= gnt_voq_i[q] && head_ordered_q[q];
      gnt_entry_o |= gnt_voq_i[q] ? head_entry_q[q] : '0;
    end
  end

  // Timeout pick, one queue per cycle
  logic [NUM_VOQS-1:0] timed_out_vec, tmo_gnt;
  logic [VOQ_W-1:0] tmo_voq;
  logic tmo_pick, tmo_any;

  for (genvar q = 0; q < NUM_VOQS; q++) begin : g_tmo_vec
    assign timed_out_vec[q] = timed_out_q[q];
  end

  csw_prio_arb #(
      .N(NUM_VOQS)
  ) u_tmo_pick (
      .req_i(timed_out_vec),
      .gnt_o(tmo_gnt),
      .idx_o(tmo_voq),
      .any_o(tmo_pick)
  );

  // A registered grant may name a head that has timed out since it was
  // offered. The grant takes it, and the timeout of that cycle is dropped;
  // the pop clears the flag. The check sits behind the pick, so the grant
  // meets only a compare and a gate there.
  assign tmo_any = tmo_pick && !(GNT_REG && (gnt_voq_i & tmo_gnt) != '0);

  always_comb begin
    tmo_slot_o = '0;
    tmo_ordered_o = 1'b0;
    tmo_entry_o = '0;
    for (int unsigned q = 0; q < NUM_VOQS; q++) begin
      if (tmo_gnt[q]) begin
        tmo_slot_o = head_q[q];
        tmo_ordered_o = head_ordered_q[q];
        tmo_entry_o = head_entry_q[q];
      end
    end
  end

  assign tmo_valid_o = tmo_any;

  // Links behind a queue tail reach the message-next pointers a cycle after
  // the append, which keeps the tail mux and the pointer decode out of the
  // rx routing cycle. A fix-up reads a link still on its way from here.
  logic [NUM_APPS-1:0] link_we_d, link_we_q;
  logic [IBUF_PTR_W-1:0] link_idx_d[NUM_APPS], link_idx_q[NUM_APPS];
  logic [IBUF_PTR_W-1:0] link_val_q[NUM_APPS];

  function automatic logic [IBUF_PTR_W-1:0] next_of(logic [IBUF_PTR_W-1:0] slot);
    logic [IBUF_PTR_W-1:0] next;
    next = msg_next_i[slot];
    for (int unsigned a = 0; a < NUM_APPS; a++) begin
      if (link_we_q[a] && link_idx_q[a] == slot) begin
        next = link_val_q[a];
      end
    end
    return next;
  endfunction

  // Second-message fix-up after a pop, one unit per pop source
  logic gnt_fix_valid_q, tmo_fix_valid_q;
  logic [VOQ_W-1:0] gnt_fix_voq_q, tmo_fix_voq_q;
  // A grant's pop that still needs the fix-up: every one with a late grant,
  // and with a registered grant only one that meets a timeout's fix-up
  logic gnt_late_d, gnt_late_q;
  logic gnt_tmo_fix;

  assign gnt_tmo_fix = tmo_fix_valid_q && tmo_fix_voq_q == gnt_voq;
  assign gnt_late_d  = alloc_gnt_i.valid && (!GNT_REG || gnt_tmo_fix);

  logic gnt_fix_sv, tmo_fix_sv;
  logic [IBUF_PTR_W-1:0] gnt_fix_slot, tmo_fix_slot;

  always_comb begin
    logic [IBUF_PTR_W-1:0] gnt_fix_head, gnt_fix_tail, tmo_fix_head, tmo_fix_tail;
    gnt_fix_head = '0;
    gnt_fix_tail = '0;
    tmo_fix_head = '0;
    tmo_fix_tail = '0;
    for (int unsigned q = 0; q < NUM_VOQS; q++) begin
      if (gnt_fix_voq_q == VOQ_W'(q)) begin
        gnt_fix_head = head_q[q];
        gnt_fix_tail = tail_q[q];
      end
      if (tmo_fix_voq_q == VOQ_W'(q)) begin
        tmo_fix_head = head_q[q];
        tmo_fix_tail = tail_q[q];
      end
    end
    gnt_fix_sv   = gnt_fix_head != gnt_fix_tail;
    gnt_fix_slot = next_of(gnt_fix_head);
    tmo_fix_sv   = tmo_fix_head != tmo_fix_tail;
    tmo_fix_slot = next_of(tmo_fix_head);
  end

  // Effective second of every queue
  logic eff_sv[NUM_VOQS];
  logic [IBUF_PTR_W-1:0] eff_second[NUM_VOQS];
  logic [LEN_W-1:0] eff_len[NUM_VOQS];
  logic eff_ordered[NUM_VOQS];
  logic [VC_W-1:0] eff_vc[NUM_VOQS];
  logic [ORDER_IDX_W-1:0] eff_entry[NUM_VOQS];

  for (genvar q = 0; q < NUM_VOQS; q++) begin : g_eff
    always_comb begin
      eff_sv[q] = second_valid_q[q];
      eff_second[q] = second_q[q];
      eff_len[q] = second_len_q[q];
      eff_ordered[q] = second_ordered_q[q];
      eff_vc[q] = second_vc_q[q];
      eff_entry[q] = second_entry_q[q];
      if (gnt_late_q && gnt_fix_voq_q == VOQ_W'(q)) begin
        eff_sv[q] = gnt_fix_sv;
        eff_second[q] = gnt_fix_slot;
        eff_len[q] = msg_len_i[gnt_fix_slot];
        eff_ordered[q] = msg_ordered_i[gnt_fix_slot];
        eff_vc[q] = msg_vc_i[gnt_fix_slot];
        eff_entry[q] = msg_entry_i[gnt_fix_slot];
      end else if (tmo_fix_valid_q && tmo_fix_voq_q == VOQ_W'(q)) begin
        eff_sv[q] = tmo_fix_sv;
        eff_second[q] = tmo_fix_slot;
        eff_len[q] = msg_len_i[tmo_fix_slot];
        eff_ordered[q] = msg_ordered_i[tmo_fix_slot];
        eff_vc[q] = msg_vc_i[tmo_fix_slot];
        eff_entry[q] = msg_entry_i[tmo_fix_slot];
      end
    end
  end

  // With a registered grant the grant arrives early, so the queue it pops
  // looks up its new second at once, from the link of its second register.
  // The second registers then hold the message behind the head, except in
  // a fix-up cycle, which the offer leaves out. A pop that meets a timeout's
  // fix-up takes the fix-up of the next cycle instead, to keep the two
  // lookups apart.
  logic gnt_third_valid;
  logic [IBUF_PTR_W-1:0] gnt_third;

  always_comb begin
    logic [IBUF_PTR_W-1:0] old_second, old_tail;
    logic old_sv;
    old_second = '0;
    old_tail = '0;
    old_sv = 1'b0;
    for (int unsigned q = 0; q < NUM_VOQS; q++) begin
      old_second |= gnt_voq_i[q] ? second_q[q] : '0;
      old_tail |= gnt_voq_i[q] ? tail_q[q] : '0;
      old_sv |= gnt_voq_i[q] && second_valid_q[q];
    end
    gnt_third_valid = old_sv && old_second != old_tail;
    gnt_third = next_of(old_second);
  end

  // Queue update
  logic [NUM_VOQS-1:0] pop_vec;

  for (genvar q = 0; q < NUM_VOQS; q++) begin : g_queue
    logic pop;
    logic popped_q;
    logic [NUM_APPS-1:0] append;
    logic first_port;
    logic incoming, two;

    logic gnt_pop;

    assign gnt_pop = gnt_voq_i[q];
    assign pop = gnt_pop || tmo_gnt[q];
    assign pop_vec[q] = pop;
    for (genvar a = 0; a < NUM_APPS; a++) begin : g_append
      assign append[a] = app_valid_i[a] && app_voq_i[a] == VOQ_W'(q);
    end
    // The released message goes ahead of the rx one
    assign first_port = !append[0];
    assign incoming = append != '0;
    assign two = &append;

    always_comb begin
      head_valid_d[q] = head_valid_q[q];
      head_d[q] = head_q[q];
      head_len_d[q] = head_len_q[q];
      head_ordered_d[q] = head_ordered_q[q];
      head_vc_d[q] = head_vc_q[q];
      head_entry_d[q] = head_entry_q[q];
      tail_d[q] = append[1] ? app_slot_i[1] : (append[0] ? app_slot_i[0] : tail_q[q]);
      timed_out_d[q] = timed_out_q[q];

      if (pop) begin
        // The second moves up; the next second is fixed up next cycle.
        head_valid_d[q] = eff_sv[q] || incoming;
        head_d[q] = eff_sv[q] ? eff_second[q] : app_slot_i[first_port];
        head_len_d[q] = eff_sv[q] ? eff_len[q] : app_len_i[first_port];
        head_ordered_d[q] = eff_sv[q] ? eff_ordered[q] : app_ordered_i[first_port];
        head_vc_d[q] = eff_sv[q] ? eff_vc[q] : app_vc_i[first_port];
        head_entry_d[q] = eff_sv[q] ? eff_entry[q] : app_entry_i[first_port];
        timed_out_d[q] = 1'b0;
      end else if (!head_valid_q[q]) begin
        if (incoming) begin
          head_valid_d[q] = 1'b1;
          head_d[q] = app_slot_i[first_port];
          head_len_d[q] = app_len_i[first_port];
          head_ordered_d[q] = app_ordered_i[first_port];
          head_vc_d[q] = app_vc_i[first_port];
          head_entry_d[q] = app_entry_i[first_port];
        end
      end else begin
        if (tick_i && head_timeout_i != '0 && !popped_q && age_q[q] >= head_timeout_i) begin
          timed_out_d[q] = 1'b1;
        end
      end
    end

    // Second message. After a pop the second is looked up again in the next
    // cycle, and that lookup stands in for these registers, so they are
    // written as if there were no pop. This keeps the late grant off them.
    // A registered grant is early, so its pop writes the new second at once.
    always_comb begin
      second_valid_d[q] = eff_sv[q];
      second_d[q] = eff_second[q];
      second_len_d[q] = eff_len[q];
      second_ordered_d[q] = eff_ordered[q];
      second_vc_d[q] = eff_vc[q];
      second_entry_d[q] = eff_entry[q];
      if (!head_valid_q[q]) begin
        second_valid_d[q] = two;
        second_d[q] = app_slot_i[1];
        second_len_d[q] = app_len_i[1];
        second_ordered_d[q] = app_ordered_i[1];
        second_vc_d[q] = app_vc_i[1];
        second_entry_d[q] = app_entry_i[1];
      end else if (incoming && !eff_sv[q]) begin
        second_valid_d[q] = 1'b1;
        second_d[q] = app_slot_i[first_port];
        second_len_d[q] = app_len_i[first_port];
        second_ordered_d[q] = app_ordered_i[first_port];
        second_vc_d[q] = app_vc_i[first_port];
        second_entry_d[q] = app_entry_i[first_port];
      end
      if (GNT_REG && gnt_pop && !gnt_tmo_fix) begin
        if (!eff_sv[q]) begin
          second_valid_d[q] = two;
          second_d[q] = app_slot_i[1];
          second_len_d[q] = app_len_i[1];
          second_ordered_d[q] = app_ordered_i[1];
          second_vc_d[q] = app_vc_i[1];
          second_entry_d[q] = app_entry_i[1];
        end else if (gnt_third_valid) begin
          second_valid_d[q] = 1'b1;
          second_d[q] = gnt_third;
          second_len_d[q] = msg_len_i[gnt_third];
          second_ordered_d[q] = msg_ordered_i[gnt_third];
          second_vc_d[q] = msg_vc_i[gnt_third];
          second_entry_d[q] = msg_entry_i[gnt_third];
        end else begin
          second_valid_d[q] = incoming;
          second_d[q] = app_slot_i[first_port];
          second_len_d[q] = app_len_i[first_port];
          second_ordered_d[q] = app_ordered_i[first_port];
          second_vc_d[q] = app_vc_i[first_port];
          second_entry_d[q] = app_entry_i[first_port];
        end
      end
    end

    // Head age in ticks. A pop is seen here a cycle late, from the fix-up
    // registers, to keep the late grant off the 16 age registers. The age in
    // the cycle after a pop is therefore stale, so it is read as 0 then.
    assign popped_q = (gnt_fix_valid_q && gnt_fix_voq_q == VOQ_W'(q)) ||
        (tmo_fix_valid_q && tmo_fix_voq_q == VOQ_W'(q));

    always_comb begin
      age_d[q] = age_q[q];
      if (popped_q) begin
        age_d[q] = AGE_W'(head_valid_q[q] && tick_i);
      end else if (!head_valid_q[q] && incoming) begin
        age_d[q] = '0;
      end else if (head_valid_q[q] && tick_i && age_q[q] != AGE_MAX) begin
        age_d[q] = age_q[q] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_q[q] <= 1'b0;
        head_q[q] <= '0;
        head_len_q[q] <= '0;
        head_ordered_q[q] <= 1'b0;
        head_vc_q[q] <= '0;
        head_entry_q[q] <= '0;
        second_valid_q[q] <= 1'b0;
        second_q[q] <= '0;
        second_len_q[q] <= '0;
        second_ordered_q[q] <= 1'b0;
        second_vc_q[q] <= '0;
        second_entry_q[q] <= '0;
        tail_q[q] <= '0;
        age_q[q] <= '0;
        timed_out_q[q] <= 1'b0;
        aged_q[q] <= 1'b0;
      end else begin
        head_valid_q[q] <= head_valid_d[q];
        head_q[q] <= head_d[q];
        head_len_q[q] <= head_len_d[q];
        head_ordered_q[q] <= head_ordered_d[q];
        head_vc_q[q] <= head_vc_d[q];
        head_entry_q[q] <= head_entry_d[q];
        second_valid_q[q] <= second_valid_d[q];
        second_q[q] <= second_d[q];
        second_len_q[q] <= second_len_d[q];
        second_ordered_q[q] <= second_ordered_d[q];
        second_vc_q[q] <= second_vc_d[q];
        second_entry_q[q] <= second_entry_d[q];
        tail_q[q] <= tail_d[q];
        age_q[q] <= age_d[q];
        timed_out_q[q] <= timed_out_d[q];
        aged_q[q] <= aged_d[q];
      end
    end

    // The aged flag is compared on the next age and registered, so that the
    // offer leaves from registers only. A new age limit therefore shows a
    // cycle later. The compare is made on the age without this cycle's pop,
    // which then only clears the result, because the grant arrives late.
    // A message that arrives at an empty queue starts at age 0, so it is
    // never aged in its first cycle. The compare is made on the age that the
    // registers alone give, and the arrival only clears the result at the
    // end, which keeps the rx decisions off the compare.
    assign age_kept[q] = popped_q ? AGE_W'(head_valid_q[q] && tick_i) :
        (head_valid_q[q] && tick_i && age_q[q] != AGE_MAX) ? age_q[q] + 1'b1 : age_q[q];
    assign aged_d[q] = !pop && !(!head_valid_q[q] && incoming) && (age_limit_i != '0) &&
        (age_kept[q] >= AGE_W'(age_limit_i));

    `CSW_ASSERT(AgedFromKept,
                aged_d[q] == (!pop && (age_limit_i != '0) && (age_d[q] >= AGE_W'(age_limit_i))))

    // Offer registers, written with the value each field takes from the
    // state of the next cycle, so that the offer leaves flops only. The pin
    // and path are the tracker's next state at the head's next entry. A
    // second is stale while a fix-up looks up the new one, so it is not
    // offered in a fix-up cycle.
    assign offer_valid_d[q] = head_valid_d[q] && !timed_out_d[q];
    assign head_pinned_d[q] = head_ordered_d[q] && pin_next_i[head_entry_d[q]];
    assign head_path_d[q] = path_next_i[head_entry_d[q]];
    assign offer_next_d[q] = GNT_REG && head_valid_d[q] && second_valid_d[q] &&
        !(tmo_any && tmo_voq == VOQ_W'(q)) && !(gnt_late_d && gnt_voq == VOQ_W'(q));
    assign second_pinned_d[q] = second_ordered_d[q] && pin_next_i[second_entry_d[q]];
    assign second_path_d[q] = path_next_i[second_entry_d[q]];
    assign second_same_d[q] = head_ordered_d[q] && second_ordered_d[q] &&
        second_entry_d[q] == head_entry_d[q];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offer_valid_q[q] <= 1'b0;
        head_pinned_q[q] <= 1'b0;
        head_path_q[q]   <= '0;
        offer_next_q[q]  <= 1'b0;
        second_pinned_q[q] <= 1'b0;
        second_path_q[q] <= '0;
        second_same_q[q] <= 1'b0;
        offer_ordered_q[q] <= 1'b0;
        offer_vc_q[q] <= '0;
        offer_len_q[q] <= '0;
        offer_next_ordered_q[q] <= 1'b0;
        offer_next_vc_q[q] <= '0;
        offer_next_len_q[q] <= '0;
      end else begin
        offer_valid_q[q] <= offer_valid_d[q];
        head_pinned_q[q] <= head_pinned_d[q];
        head_path_q[q]   <= head_path_d[q];
        offer_next_q[q]  <= offer_next_d[q];
        second_pinned_q[q] <= second_pinned_d[q];
        second_path_q[q] <= second_path_d[q];
        second_same_q[q] <= second_same_d[q];
        offer_ordered_q[q] <= head_ordered_d[q];
        offer_vc_q[q] <= head_vc_d[q];
        offer_len_q[q] <= head_len_d[q];
        offer_next_ordered_q[q] <= second_ordered_d[q];
        offer_next_vc_q[q] <= second_vc_d[q];
        offer_next_len_q[q] <= second_len_d[q];
      end
    end

    // Offer from registers only
    localparam int unsigned CLS = q / NUM_PORTS;
    localparam int unsigned PORT = q % NUM_PORTS;
    assign alloc_req_o[CLS][PORT].valid = offer_valid_q[q];
    assign alloc_req_o[CLS][PORT].aged = aged_q[q];
    assign alloc_req_o[CLS][PORT].ordered = offer_ordered_q[q];
    assign alloc_req_o[CLS][PORT].vc = offer_vc_q[q];
    assign alloc_req_o[CLS][PORT].len = offer_len_q[q];
    assign alloc_req_o[CLS][PORT].pinned = OFFER_PINS && head_pinned_q[q];
    assign alloc_req_o[CLS][PORT].path = OFFER_PINS ? head_path_q[q] : '0;
    // The second, for the allocator to take in the cycle it pops the head
    assign alloc_req_o[CLS][PORT].next_valid = offer_next_q[q];
    assign alloc_req_o[CLS][PORT].next_ordered = offer_next_ordered_q[q];
    assign alloc_req_o[CLS][PORT].next_vc = offer_next_vc_q[q];
    assign alloc_req_o[CLS][PORT].next_len = offer_next_len_q[q];
    assign alloc_req_o[CLS][PORT].next_pinned = OFFER_PINS && second_pinned_q[q];
    assign alloc_req_o[CLS][PORT].next_path = OFFER_PINS ? second_path_q[q] : '0;
    assign alloc_req_o[CLS][PORT].next_same = OFFER_PINS && second_same_q[q];

    // The offer registers hold the select of the current state
    `CSW_ASSERT(OfferValidExact, offer_valid_q[q] == (head_valid_q[q] && !timed_out_q[q]))
    `CSW_ASSERT(OfferPinExact,
                head_pinned_q[q] == (head_ordered_q[q] && entry_pinned_i[head_entry_q[q]]) &&
                head_path_q[q] == entry_path_i[head_entry_q[q]])
    `CSW_ASSERT(OfferCopiesExact,
                offer_ordered_q[q] == head_ordered_q[q] && offer_vc_q[q] == head_vc_q[q] &&
                offer_len_q[q] == head_len_q[q] &&
                offer_next_ordered_q[q] == second_ordered_q[q] &&
                offer_next_vc_q[q] == second_vc_q[q] && offer_next_len_q[q] == second_len_q[q])
    `CSW_ASSERT(SecondPinExact,
                second_pinned_q[q] == (second_ordered_q[q] && entry_pinned_i[second_entry_q[q]]) &&
                second_path_q[q] == entry_path_i[second_entry_q[q]] &&
                second_same_q[q] == (head_ordered_q[q] && second_ordered_q[q] &&
                                     second_entry_q[q] == head_entry_q[q]))
    `CSW_ASSERT(OfferNextExact,
                offer_next_q[q] == (GNT_REG && head_valid_q[q] && second_valid_q[q] &&
                !(tmo_fix_valid_q && tmo_fix_voq_q == VOQ_W'(q)) &&
                !(gnt_late_q && gnt_fix_voq_q == VOQ_W'(q))))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_fix_valid_q <= 1'b0;
      gnt_late_q      <= 1'b0;
      gnt_fix_voq_q   <= '0;
      tmo_fix_valid_q <= 1'b0;
      tmo_fix_voq_q   <= '0;
    end else begin
      gnt_fix_valid_q <= alloc_gnt_i.valid;
      gnt_late_q      <= gnt_late_d;
      gnt_fix_voq_q   <= gnt_voq;
      tmo_fix_valid_q <= tmo_any;
      tmo_fix_voq_q   <= tmo_voq;
    end
  end

  // Link behind the old tail, or behind the released message when both
  // appends go to one queue. A lone message popped in the same cycle leaves,
  // so nothing is linked behind it, and its slot may go straight on to the
  // error queue, whose own link must not meet a late one here.
  logic [IBUF_PTR_W-1:0] app_old_tail [NUM_APPS];
  logic [IBUF_PTR_W-1:0] app_old_head [NUM_APPS];
  logic [  NUM_APPS-1:0] app_nonempty;
  logic [  NUM_APPS-1:0] app_leaves;

  always_comb begin
    for (int unsigned a = 0; a < NUM_APPS; a++) begin
      app_old_tail[a] = '0;
      app_old_head[a] = '0;
      app_nonempty[a] = 1'b0;
      for (int unsigned q = 0; q < NUM_VOQS; q++) begin
        if (app_voq_i[a] == VOQ_W'(q)) begin
          app_old_tail[a] = tail_q[q];
          app_old_head[a] = head_q[q];
          app_nonempty[a] = head_valid_q[q];
        end
      end
      app_leaves[a] = app_old_head[a] == app_old_tail[a] &&
          ((alloc_gnt_i.valid && gnt_voq == app_voq_i[a]) || (tmo_any && tmo_voq == app_voq_i[a]));
    end

    link_we_d[0]  = app_valid_i[0] && app_nonempty[0] && !app_leaves[0];
    link_idx_d[0] = app_old_tail[0];

    if (&app_valid_i && app_voq_i[0] == app_voq_i[1]) begin
      link_we_d[1]  = 1'b1;
      link_idx_d[1] = app_slot_i[0];
    end else begin
      link_we_d[1]  = app_valid_i[1] && app_nonempty[1] && !app_leaves[1];
      link_idx_d[1] = app_old_tail[1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_we_q <= '0;
      for (int unsigned a = 0; a < NUM_APPS; a++) begin
        link_idx_q[a] <= '0;
        link_val_q[a] <= '0;
      end
    end else begin
      link_we_q <= link_we_d;
      for (int unsigned a = 0; a < NUM_APPS; a++) begin
        link_idx_q[a] <= link_idx_d[a];
        link_val_q[a] <= app_slot_i[a];
      end
    end
  end

  // Head read ahead: while none is named, a message appended in the last
  // cycle that is now the head of its queue (the rx one if both are), named
  // until its queue pops. The appends are taken into registers as they come
  // (their slots are the link registers), so the rx path meets no more than
  // those registers here, and the check runs on registers in the next cycle.
  logic pf_valid_q;
  logic [VOQ_W-1:0] pf_voq_q;
  logic [IBUF_PTR_W-1:0] pf_slot_q;
  logic [LEN_W-1:0] pf_len_q;
  logic pf_valid;
  logic [VOQ_W-1:0] pf_voq;
  logic [IBUF_PTR_W-1:0] pf_slot;
  logic [LEN_W-1:0] pf_len;

  if (GNT_REG) begin : g_pf
    logic [NUM_APPS-1:0] cand_valid_q, cand_head;
    logic [VOQ_W-1:0] cand_voq_q[NUM_APPS];
    logic [LEN_W-1:0] cand_len_q[NUM_APPS];
    logic cand_sel, pf_pop;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        cand_valid_q <= '0;
        for (int unsigned a = 0; a < NUM_APPS; a++) begin
          cand_voq_q[a] <= '0;
          cand_len_q[a] <= '0;
        end
      end else begin
        cand_valid_q <= app_valid_i;
        cand_voq_q   <= app_voq_i;
        cand_len_q   <= app_len_i;
      end
    end

    always_comb begin
      for (int unsigned a = 0; a < NUM_APPS; a++) begin
        cand_head[a] = cand_valid_q[a] && head_valid_q[cand_voq_q[a]] &&
            head_q[cand_voq_q[a]] == link_val_q[a];
      end
      cand_sel = cand_head[1];
      pf_valid = pf_valid_q || cand_head != '0;
      pf_voq   = pf_valid_q ? pf_voq_q : cand_voq_q[cand_sel];
      pf_slot  = pf_valid_q ? pf_slot_q : link_val_q[cand_sel];
      pf_len   = pf_valid_q ? pf_len_q : cand_len_q[cand_sel];
    end

    assign pf_pop = pf_valid && pop_vec[pf_voq];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pf_valid_q <= 1'b0;
        pf_voq_q   <= '0;
        pf_slot_q  <= '0;
        pf_len_q   <= '0;
      end else begin
        pf_valid_q <= pf_valid && !pf_pop;
        pf_voq_q   <= pf_voq;
        pf_slot_q  <= pf_slot;
        pf_len_q   <= pf_len;
      end
    end

    `CSW_ASSERT(PrefetchIsHead,
                pf_valid |-> head_valid_q[pf_voq] && head_q[pf_voq] == pf_slot &&
                head_len_q[pf_voq] == pf_len)
  end else begin : g_no_pf
    assign pf_valid_q = 1'b0;
    assign pf_voq_q   = '0;
    assign pf_slot_q  = '0;
    assign pf_len_q   = '0;
    assign pf_valid   = 1'b0;
    assign pf_voq     = '0;
    assign pf_slot    = '0;
    assign pf_len     = '0;

    logic unused_pf;
    assign unused_pf = ^{pop_vec, pf_slot_q, pf_len_q, pf_voq};
  end

  // The grant can name only a head that was offered, which a head named
  // from the appends of the last cycle was not, so the registered one is
  // compared
  assign pf_valid_o = pf_valid;
  assign pf_slot_o  = pf_slot;
  assign pf_len_o   = pf_len;
  assign gnt_pf_o   = pf_valid_q && alloc_gnt_i.valid && gnt_voq == pf_voq_q;

  assign next_we_o  = link_we_q;
  assign next_idx_o = link_idx_q;
  assign next_val_o = link_val_q;

  logic unused_gnt_vc;
  assign unused_gnt_vc = ^{alloc_gnt_i.vc, alloc_gnt_i.path, alloc_gnt_i.fast};

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned q = 0; q < NUM_VOQS; q++) begin
      busy_o |= head_valid_q[q];
    end
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS)
  `CSW_ASSERT(GrantPortInRange, alloc_gnt_i.valid |-> 32'(alloc_gnt_i.port) < NUM_PORTS)
  `CSW_ASSERT(GrantOffered,
              alloc_gnt_i.valid |-> head_valid_q[gnt_voq] && (GNT_REG || !timed_out_q[gnt_voq]))
  `CSW_ASSERT(GrantNotTimeout, alloc_gnt_i.valid && tmo_any |-> gnt_voq != tmo_voq)
  `CSW_ASSERT(FixSourcesApart,
              gnt_fix_valid_q && tmo_fix_valid_q |-> gnt_fix_voq_q != tmo_fix_voq_q)
  `CSW_ASSERT(GrantKnown, !$isunknown(alloc_gnt_i.valid))
  `CSW_ASSERT(GrantVoqOneHot, gnt_voq_i == (NUM_VOQS'(alloc_gnt_i.valid) << gnt_voq))
  `CSW_ASSERT(AppendsApart, &app_valid_i |-> app_slot_i[0] != app_slot_i[1])
  `CSW_ASSERT(LinksApart, &link_we_q |-> link_idx_q[0] != link_idx_q[1])

endmodule
