// Slice operations of one ingress, in builds with a snoop filter
//
// A message that makes an operation joins a list linked through next
// pointers of our own: one list for the kinds other than Lookup and one list
// of Lookups per slice. Each cycle one list head is read from a copy of the
// headers into that list's small output queue, the other kinds first and the
// Lookup lists round robin among those whose queue has room, so a slice that
// takes no Lookup never holds up the Lookups to the others. A held message
// waits for a verdict that names its slot and generation bit. A matching
// verdict is handed back to be linked into the message's VOQ, or, for a late
// snoop answer, the message is discarded flit by flit.
`include "csw_assert.svh"

module csw_ingress_coh
  import csw_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // header copy, written with every stored header
    input  logic                      hdr_we_i,
    input  logic     [IBUF_PTR_W-1:0] hdr_waddr_i,
    input  hdr_t                      hdr_wdata_i,
    // operation of a message from rx, a cycle after the cycle that decided it
    input  logic                      rx_app_i,
    input  logic     [IBUF_PTR_W-1:0] rx_slot_i,
    input  cop_e                      rx_kind_i,
    input  logic     [   SLICE_W-1:0] rx_slice_i,
    // Lookup of an ordered read, a cycle after it left the wait queue
    input  logic                      wait_app_i,
    input  logic     [IBUF_PTR_W-1:0] wait_slot_i,
    // flit lists of the buffer, for discards
    input  logic     [IBUF_PTR_W-1:0] flit_next_i      [IBUF_DEPTH],
    input  logic     [     LEN_W-1:0] msg_len_i        [IBUF_DEPTH],
    // slot of a consumed message, freed once its operation has gone
    output logic                      free_valid_o,
    output logic     [IBUF_PTR_W-1:0] free_slot_o,
    // flit of a discarded snoop answer
    output logic                      drop_free_valid_o,
    output logic     [IBUF_PTR_W-1:0] drop_free_slot_o,
    // slices
    output coh_op_t                   coh_op_o,
    input  logic                      coh_op_ready_i,
    output coh_op_t                   coh_lkp_o        [NUM_SLICES],
    input  logic     [NUM_SLICES-1:0] coh_lkp_ready_i,
    input  coh_rel_t                  coh_rel_i,
    // released message, to be linked into its VOQ
    output logic                      link_valid_o,
    output logic     [IBUF_PTR_W-1:0] link_slot_o,
    output logic                      busy_o
);

  localparam int unsigned NUM_LISTS = 1 + NUM_SLICES;
  localparam int unsigned LIST_OTHER = 0;
  localparam int unsigned LIST_LOOKUP = 1;
  localparam int unsigned OUT_DEPTH = 2;
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  typedef struct packed {
    cop_e                  kind;
    logic [IBUF_PTR_W-1:0] slot;
    logic                  gen;
    hdr_t                  hdr;
  } out_op_t;

  typedef struct packed {
    logic [IBUF_PTR_W-1:0] slot;
    logic                  gen;
    hdr_t                  hdr;
  } out_lkp_t;

  localparam int unsigned OUT_W = $bits(out_op_t);
  localparam int unsigned LKP_W = $bits(out_lkp_t);

  // Per-slot state
  logic [IBUF_PTR_W-1:0] op_next_q[IBUF_DEPTH];
  cop_e kind_q[IBUF_DEPTH];
  logic [SLICE_W-1:0] slice_q[IBUF_DEPTH];
  logic [IBUF_DEPTH-1:0] held_q, gen_q;

  // Lists. A Lookup list can take two appends in one cycle, the read leaving
  // the wait queue first and the one from rx behind it.
  logic [SLICE_W-1:0] rx_slice, wait_slice;
  logic [NUM_LISTS-1:0] list_app, list_wait_app, list_pop, list_last;
  logic list_valid_d[NUM_LISTS], list_valid_q[NUM_LISTS];
  logic [IBUF_PTR_W-1:0] list_head_d[NUM_LISTS], list_head_q[NUM_LISTS];
  logic [IBUF_PTR_W-1:0] list_tail_d[NUM_LISTS], list_tail_q[NUM_LISTS];
  logic [IBUF_PTR_W-1:0] list_first[NUM_LISTS];

  assign rx_slice = rx_slice_i;
  assign wait_slice = slice_q[wait_slot_i];

  assign list_app[LIST_OTHER] = rx_app_i && rx_kind_i != COP_LOOKUP;
  assign list_wait_app[LIST_OTHER] = 1'b0;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_list_app
    assign list_app[LIST_LOOKUP+s] = rx_app_i && rx_kind_i == COP_LOOKUP && rx_slice == SLICE_W'(s);
    assign list_wait_app[LIST_LOOKUP+s] = wait_app_i && wait_slice == SLICE_W'(s);
  end

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    assign list_first[l] = list_wait_app[l] ? wait_slot_i : rx_slot_i;
    assign list_last[l]  = list_pop[l] && list_head_q[l] == list_tail_q[l];

    always_comb begin
      list_valid_d[l] = list_valid_q[l];
      list_head_d[l]  = list_head_q[l];
      list_tail_d[l]  = list_app[l] ? rx_slot_i : list_wait_app[l] ? wait_slot_i : list_tail_q[l];
      if (list_last[l] || !list_valid_q[l]) begin
        list_valid_d[l] = list_app[l] || list_wait_app[l];
        list_head_d[l]  = list_first[l];
      end else if (list_pop[l]) begin
        list_head_d[l] = op_next_q[list_head_q[l]];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        list_valid_q[l] <= 1'b0;
        list_head_q[l]  <= '0;
        list_tail_q[l]  <= '0;
      end else begin
        list_valid_q[l] <= list_valid_d[l];
        list_head_q[l]  <= list_head_d[l];
        list_tail_q[l]  <= list_tail_d[l];
      end
    end

    `CSW_ASSERT(PopNonEmpty, list_pop[l] |-> list_valid_q[l])
  end

  // Issue: one list head per cycle is read from the header copy. The room of
  // an output queue counts the read still on its way to it.
  logic iss_valid_q, iss_lookup_q;
  logic [SLICE_W-1:0] iss_slice_q;
  logic [IBUF_PTR_W-1:0] iss_slot_q;
  logic [OUT_CNT_W-1:0] other_count;
  logic [OUT_CNT_W-1:0] lookup_count[NUM_SLICES];
  logic other_room, issue_other, issue_lookup, issue_lookup_any, issue;
  logic [NUM_SLICES-1:0] lookup_room, lookup_req, unused_lookup_gnt;
  logic [SLICE_W-1:0] lookup_pick;
  logic [IBUF_PTR_W-1:0] issue_slot;

  assign other_room  = 32'(other_count) + 32'(iss_valid_q && !iss_lookup_q) < OUT_DEPTH;
  assign issue_other = other_room && list_valid_q[LIST_OTHER];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lookup_room
    assign lookup_room[s] = 32'(lookup_count[s]) +
        32'(iss_valid_q && iss_lookup_q && iss_slice_q == SLICE_W'(s)) < OUT_DEPTH;
    assign lookup_req[s] = lookup_room[s] && list_valid_q[LIST_LOOKUP+s];
  end

  csw_rr_arb #(
      .N(NUM_SLICES)
  ) u_lookup_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (lookup_req),
      .update_i(issue_lookup),
      .gnt_o   (unused_lookup_gnt),
      .idx_o   (lookup_pick),
      .any_o   (issue_lookup_any)
  );

  assign issue_lookup = !issue_other && issue_lookup_any;
  assign issue = issue_other || issue_lookup_any;

  always_comb begin
    list_pop   = '0;
    issue_slot = list_head_q[LIST_OTHER];
    if (issue_other) begin
      list_pop[LIST_OTHER] = 1'b1;
    end else if (issue_lookup) begin
      list_pop[LIST_LOOKUP+32'(lookup_pick)] = 1'b1;
      issue_slot = list_head_q[LIST_LOOKUP+32'(lookup_pick)];
    end
  end

  hdr_t read_hdr;

  csw_ram_1r1w #(
      .DEPTH(IBUF_DEPTH),
      .WIDTH(HDR_W)
  ) u_hdr_ram (
      .clk_i  (clk_i),
      .we_i   (hdr_we_i),
      .waddr_i(hdr_waddr_i),
      .wdata_i(hdr_wdata_i),
      .re_i   (issue),
      .raddr_i(issue_slot),
      .rdata_o(read_hdr)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      iss_valid_q  <= 1'b0;
      iss_lookup_q <= 1'b0;
      iss_slice_q  <= '0;
      iss_slot_q   <= '0;
    end else begin
      iss_valid_q  <= issue;
      iss_lookup_q <= issue_lookup;
      iss_slice_q  <= lookup_pick;
      iss_slot_q   <= issue_slot;
    end
  end

  // Output queues
  out_op_t read_op, other_head;
  out_lkp_t read_lkp;
  logic other_valid, other_take, other_room_unused;

  always_comb begin
    read_op.kind  = kind_q[iss_slot_q];
    read_op.slot  = iss_slot_q;
    read_op.gen   = gen_q[iss_slot_q];
    read_op.hdr   = read_hdr;
    read_lkp.slot = iss_slot_q;
    read_lkp.gen  = gen_q[iss_slot_q];
    read_lkp.hdr  = read_hdr;
  end

  csw_fifo #(
      .DEPTH(OUT_DEPTH),
      .WIDTH(OUT_W)
  ) u_other_out (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(iss_valid_q && !iss_lookup_q),
      .ready_o(other_room_unused),
      .data_i (read_op),
      .valid_o(other_valid),
      .ready_i(other_take),
      .data_o (other_head),
      .count_o(other_count)
  );

  assign other_take = other_valid && coh_op_ready_i;

  always_comb begin
    coh_op_o = '0;
    coh_op_o.valid = other_valid;
    coh_op_o.kind = other_head.kind;
    coh_op_o.port = PORT_W'(PORT_ID);
    coh_op_o.slot = other_head.slot;
    coh_op_o.gen = other_head.gen;
    coh_op_o.hdr = other_head.hdr;
  end

  logic [NUM_SLICES-1:0] lookup_valid, lookup_room_unused;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lookup_out
    logic [LKP_W-1:0] head_bits;
    out_lkp_t head;

    csw_fifo #(
        .DEPTH(OUT_DEPTH),
        .WIDTH(LKP_W)
    ) u_lookup_out (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(iss_valid_q && iss_lookup_q && iss_slice_q == SLICE_W'(s)),
        .ready_o(lookup_room_unused[s]),
        .data_i (read_lkp),
        .valid_o(lookup_valid[s]),
        .ready_i(coh_lkp_ready_i[s]),
        .data_o (head_bits),
        .count_o(lookup_count[s])
    );

    assign head = out_lkp_t'(head_bits);

    always_comb begin
      coh_lkp_o[s] = '0;
      coh_lkp_o[s].valid = lookup_valid[s];
      coh_lkp_o[s].kind = COP_LOOKUP;
      coh_lkp_o[s].port = PORT_W'(PORT_ID);
      coh_lkp_o[s].slot = head.slot;
      coh_lkp_o[s].gen = head.gen;
      coh_lkp_o[s].hdr = head.hdr;
    end

    `CSW_ASSERT(LookupRoom,
                iss_valid_q && iss_lookup_q && iss_slice_q == SLICE_W'(s) |-> lookup_room_unused[s])
    `CSW_ASSERT(LookupSlice, lookup_valid[s] |-> head.hdr.addr[SLICE_W-1:0] == SLICE_W'(s))
  end

  // Operation taken: a consumed message is freed
  assign free_valid_o = other_take &&
      (other_head.kind == COP_SNOOP || other_head.kind == COP_BI_RSP);
  assign free_slot_o = other_head.slot;

  // Verdict, registered and then checked against the held slot. Only a snoop
  // answer can be dropped, and a drop verdict for any other held message
  // releases it.
  coh_rel_t rel_q;
  logic rel_match, rel_drop;
  logic link_valid_q;
  logic [IBUF_PTR_W-1:0] link_slot_q;

  assign rel_match = rel_q.valid && held_q[rel_q.slot] && gen_q[rel_q.slot] == rel_q.gen;
  assign rel_drop  = rel_q.drop && kind_q[rel_q.slot] == COP_COUNT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_q <= '0;
      link_valid_q <= 1'b0;
      link_slot_q <= '0;
    end else begin
      rel_q <= coh_rel_i;
      link_valid_q <= rel_match && !rel_drop;
      link_slot_q <= rel_q.slot;
    end
  end

  assign link_valid_o = link_valid_q;
  assign link_slot_o  = link_slot_q;

  // Discards, queued through the next pointers and freed one flit a cycle
  logic drop_app, drop_pop, drop_valid_q;
  logic [IBUF_PTR_W-1:0] drop_head_q, drop_tail_q;
  logic walk_valid_q;
  logic [IBUF_PTR_W-1:0] walk_slot_q;
  logic [LEN_W-1:0] walk_left_q;
  logic walk_last;

  assign drop_app  = rel_match && rel_drop;
  assign walk_last = walk_valid_q && walk_left_q == '0;
  assign drop_pop  = drop_valid_q && (!walk_valid_q || walk_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_head_q  <= '0;
      drop_tail_q  <= '0;
      walk_valid_q <= 1'b0;
      walk_slot_q  <= '0;
      walk_left_q  <= '0;
    end else begin
      if (drop_app) begin
        drop_tail_q <= rel_q.slot;
      end
      if ((drop_pop && drop_head_q == drop_tail_q) || !drop_valid_q) begin
        drop_valid_q <= drop_app;
        drop_head_q  <= rel_q.slot;
      end else if (drop_pop) begin
        drop_head_q <= op_next_q[drop_head_q];
      end

      if (drop_pop) begin
        walk_valid_q <= 1'b1;
        walk_slot_q  <= drop_head_q;
        walk_left_q  <= msg_len_i[drop_head_q];
      end else if (walk_last) begin
        walk_valid_q <= 1'b0;
      end else if (walk_valid_q) begin
        walk_slot_q <= flit_next_i[walk_slot_q];
        walk_left_q <= walk_left_q - 1'b1;
      end
    end
  end

  assign drop_free_valid_o = walk_valid_q;
  assign drop_free_slot_o  = walk_slot_q;

  // Per-slot updates
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        op_next_q[s] <= '0;
        kind_q[s] <= COP_LOOKUP;
        slice_q[s] <= '0;
      end
      held_q <= '0;
      gen_q  <= '0;
    end else begin
      for (int unsigned l = 0; l < NUM_LISTS; l++) begin
        if ((list_app[l] || list_wait_app[l]) && list_valid_q[l] && !list_last[l]) begin
          op_next_q[list_tail_q[l]] <= list_first[l];
        end
        if (list_app[l] && list_wait_app[l]) begin
          op_next_q[wait_slot_i] <= rx_slot_i;
        end
      end
      // A held message has left its operation list, so the discard queue
      // can reuse its next pointer.
      if (drop_app && drop_valid_q && !(drop_pop && drop_head_q == drop_tail_q)) begin
        op_next_q[drop_tail_q] <= rel_q.slot;
      end
      if (hdr_we_i) begin
        slice_q[hdr_waddr_i] <= hdr_wdata_i.addr[SLICE_W-1:0];
      end
      if (rx_app_i) begin
        kind_q[rx_slot_i] <= rx_kind_i;
        held_q[rx_slot_i] <= rx_kind_i != COP_SNOOP && rx_kind_i != COP_BI_RSP;
      end
      if (wait_app_i) begin
        kind_q[wait_slot_i] <= COP_LOOKUP;
        held_q[wait_slot_i] <= 1'b1;
      end
      if (rel_match) begin
        held_q[rel_q.slot] <= 1'b0;
        gen_q[rel_q.slot]  <= !gen_q[rel_q.slot];
      end
    end
  end

  always_comb begin
    busy_o = iss_valid_q || other_valid || lookup_valid != '0 || link_valid_q || held_q != '0 ||
        drop_valid_q || walk_valid_q;
    for (int unsigned l = 0; l < NUM_LISTS; l++) begin
      busy_o |= list_valid_q[l];
    end
  end

  logic unused_room;
  assign unused_room = other_room_unused ^ (^lookup_room_unused) ^ (^unused_lookup_gnt);

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, PORT_ID < MAX_PORTS)
  `CSW_ASSERT(AppendsApart, rx_app_i && wait_app_i |-> rx_slot_i != wait_slot_i)
  `CSW_ASSERT(OtherRoom, iss_valid_q && !iss_lookup_q |-> other_room_unused)
  `CSW_ASSERT(OfferHeld, coh_op_o.valid && !coh_op_ready_i |=> coh_op_o.valid && $stable(coh_op_o))
  `CSW_ASSERT(OtherNotLookup, coh_op_o.valid |-> coh_op_o.kind != COP_LOOKUP)
  logic rx_lookup;
  assign rx_lookup = rx_app_i && rx_kind_i == COP_LOOKUP;
  `CSW_ASSERT(RxLookupAfterHeader, rx_lookup |-> $past(hdr_we_i) && $past(hdr_waddr_i) == rx_slot_i)
  `CSW_ASSERT(RxLookupSlice, rx_lookup |-> $past(hdr_wdata_i.addr[SLICE_W-1:0]) == rx_slice_i)
  `CSW_ASSERT(RxHeaderOld, rx_app_i |-> !(hdr_we_i && hdr_waddr_i == rx_slot_i))
  `CSW_ASSERT(WaitHeaderOld, wait_app_i |-> !(hdr_we_i && hdr_waddr_i == wait_slot_i))
  `CSW_ASSERT(NewHoldFree, rx_app_i |-> !held_q[rx_slot_i])
  `CSW_ASSERT(WaitHoldFree, wait_app_i |-> !held_q[wait_slot_i])
  `CSW_ASSERT(FreesApart, free_valid_o && drop_free_valid_o |-> free_slot_o != drop_free_slot_o)
  `CSW_ASSERT(DropNotWhileListed, drop_app |-> !(drop_valid_q && drop_tail_q == rel_q.slot))
  `CSW_ASSERT(ReleaseKnown, !$isunknown({coh_rel_i.valid, coh_op_ready_i, coh_lkp_ready_i}))

endmodule
