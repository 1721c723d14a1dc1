// Proof wrapper of the slot bookkeeping of csw_ingress_buf
//
// The wrapper plays the receive side, the queues and the error and slice
// paths. It stores messages of up to MAX_MSG_FLITS flits on any VC, chained
// as the receive side chains them, ends an open message early as a partial
// job, grants any whole message that waits, and hands any whole message to
// the error or slice side (a kill), which then frees its slots in any order
// and several in one cycle. A link drop discards the open messages. A flit
// is stored only while the slots used a cycle earlier, with that cycle's
// store, leave one free. The credit unit keeps this, because a freed slot's
// credit waits in its pending count for at least a cycle before it returns.
//
// The queues also name any waiting whole message as the head to read ahead,
// and a grant of it may be fast, which sends its first flit in the grant's
// cycle if the read register holds it.
//
// Ghost state per slot says which message a slot belongs to and where: its
// head slot, its place in the message, and whether the message is being
// read or was killed. The invariants at the end tie the buffer's free mask,
// open mask, flit chains and read pointer to it, so that induction closes.
module csw_ingress_buf_formal
  import csw_pkg::*;
#(
    parameter  int unsigned VCS_PER_CLASS = 1,
    // Assert the ghost invariants, which only induction needs
    parameter  bit          INVARIANTS    = 1'b1,
    localparam int unsigned NUM_VCS       = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W      = $clog2(NUM_VCS),
    localparam int unsigned INC_W         = 4,
    localparam int unsigned SLOTS         = IBUF_DEPTH,
    localparam int unsigned PTR_W         = IBUF_PTR_W,
    localparam int unsigned FLIT_W        = 256,
    localparam int unsigned NUM_PORTS     = 2,
    localparam int unsigned VOQ_W         = $clog2(NUM_CLASSES * NUM_PORTS)
) (
    input logic                clk_i,
    input logic                reset_i,
    input logic                link_up_i,
    // rx flit: store, or end the open message of its VC early
    input logic                flit_i,
    input logic [VC_IDX_W-1:0] flit_vc_i,
    input logic                flit_last_i,
    input logic                flit_cut_i,
    input logic                drop_i,
    // grant of a waiting message, and a message handed to the error side
    input logic                gnt_i,
    input logic [   PTR_W-1:0] gnt_head_i,
    input logic                gnt_fast_i,
    input logic                pf_i,
    input logic [   PTR_W-1:0] pf_head_i,
    input logic                kill_i,
    input logic [   PTR_W-1:0] kill_head_i,
    // frees of killed slots
    input logic                err_i,
    input logic [   PTR_W-1:0] err_slot_i,
    input logic                coh_i,
    input logic [   PTR_W-1:0] coh_slot_i,
    input logic                coh_drop_i,
    input logic [   PTR_W-1:0] coh_drop_slot_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // Ghost state
  logic [SLOTS-1:0] used;
  logic [PTR_W-1:0] head_q[SLOTS];
  logic [LEN_W-1:0] pos_q[SLOTS];
  logic [SLOTS-1:0] reading_q, dead_q;
  logic [LEN_W-1:0] links_q[SLOTS];
  logic [SLOTS-1:0] done_q;
  logic [LEN_W-1:0] read_links_q;
  logic [NUM_VCS-1:0] vc_open_q;
  logic [PTR_W-1:0] vc_head_q[NUM_VCS], vc_last_q[NUM_VCS];
  logic [LEN_W-1:0] vc_count_q[NUM_VCS];
  logic room_q;

  // Buffer ports
  logic [PTR_W-1:0] alloc_slot;
  logic store, store_head, store_open, clear_open, link_flit, cut;
  logic [PTR_W-1:0] last_slot;
  logic [NUM_VCS-1:0][LEN_W-1:0] open_flits;
  logic [NUM_VCS-1:0][INC_W-1:0] free_inc;
  alloc_gnt_t alloc_gnt;
  logic [PTR_W-1:0] gnt_slot;
  logic [LEN_W-1:0] gnt_len;
  logic pf_valid, gnt_pf;
  logic [LEN_W-1:0] pf_len;
  logic err_free, coh_free, coh_drop, drop_credit;
  logic rd_more;

  // Receive side
  logic is_head, is_last, complete;
  logic [PTR_W-1:0] msg_head;

  always_comb begin
    is_head = !vc_open_q[flit_vc_i];
    cut = link_up_i && flit_i && flit_cut_i && !is_head;
    store = link_up_i && flit_i && !cut && room_q;
    is_last = flit_last_i || (!is_head && 32'(vc_count_q[flit_vc_i]) == MAX_MSG_FLITS - 1);
    store_head = store && is_head;
    link_flit = store && !is_head;
    last_slot = vc_last_q[flit_vc_i];
    store_open = store && !is_last;
    clear_open = (store && !is_head && is_last) || cut;
    complete = (store && is_last) || cut;
    msg_head = is_head ? alloc_slot : vc_head_q[flit_vc_i];
    drop_credit = link_up_i && drop_i && !store && !cut;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      open_flits[v] = vc_open_q[v] ? vc_count_q[v] : '0;
    end
  end

  // Grants, kills and frees
  logic grant, kill;

  always_comb begin
    rd_more = u_buf.rd_valid_q && u_buf.rd_left_q != '0;
    grant = gnt_i && used[gnt_head_i] && head_q[gnt_head_i] == gnt_head_i &&
        pos_q[gnt_head_i] == '0 && !reading_q[gnt_head_i] && !dead_q[gnt_head_i] &&
        done_q[gnt_head_i] && !rd_more;
    kill = kill_i && used[kill_head_i] && head_q[kill_head_i] == kill_head_i &&
        pos_q[kill_head_i] == '0 && !reading_q[kill_head_i] && !dead_q[kill_head_i] &&
        done_q[kill_head_i] && !(grant && gnt_head_i == kill_head_i);
    pf_valid = pf_i && used[pf_head_i] && head_q[pf_head_i] == pf_head_i &&
        pos_q[pf_head_i] == '0 && !reading_q[pf_head_i] && !dead_q[pf_head_i] &&
        done_q[pf_head_i];
    pf_len = links_q[pf_head_i];
    gnt_pf = grant && pf_valid && gnt_head_i == pf_head_i;
    alloc_gnt = '0;
    alloc_gnt.valid = grant;
    alloc_gnt.fast = gnt_fast_i;
    gnt_slot = gnt_head_i;
    gnt_len = links_q[gnt_head_i];
    err_free = err_i && used[err_slot_i] && dead_q[err_slot_i];
    coh_free = coh_i && used[coh_slot_i] && dead_q[coh_slot_i] &&
        !(err_free && err_slot_i == coh_slot_i);
    coh_drop = coh_drop_i && used[coh_drop_slot_i] && dead_q[coh_drop_slot_i] &&
        !(err_free && err_slot_i == coh_drop_slot_i) &&
        !(coh_free && coh_slot_i == coh_drop_slot_i);
  end

  // Ghost updates
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        head_q[s]  <= '0;
        pos_q[s]   <= '0;
        links_q[s] <= '0;
      end
      reading_q <= '0;
      dead_q <= '0;
      done_q <= '0;
      read_links_q <= '0;
      vc_open_q <= '0;
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        vc_head_q[v]  <= '0;
        vc_last_q[v]  <= '0;
        vc_count_q[v] <= '0;
      end
      room_q <= 1'b1;
    end else begin
      room_q <= !(&(used | (SLOTS'(store) << alloc_slot)));
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (grant && used[s] && !reading_q[s] && !dead_q[s] && head_q[s] == gnt_head_i) begin
          reading_q[s] <= 1'b1;
        end
        if (kill && used[s] && !reading_q[s] && !dead_q[s] && head_q[s] == kill_head_i) begin
          dead_q[s] <= 1'b1;
        end
      end
      if (grant) begin
        read_links_q <= links_q[gnt_head_i];
      end
      if (store) begin
        head_q[alloc_slot] <= msg_head;
        pos_q[alloc_slot] <= is_head ? '0 : vc_count_q[flit_vc_i];
        reading_q[alloc_slot] <= 1'b0;
        dead_q[alloc_slot] <= 1'b0;
        links_q[msg_head] <= is_head ? '0 : vc_count_q[flit_vc_i];
        done_q[msg_head] <= is_last;
        vc_open_q[flit_vc_i] <= !is_last;
        vc_head_q[flit_vc_i] <= msg_head;
        vc_last_q[flit_vc_i] <= alloc_slot;
        vc_count_q[flit_vc_i] <= is_head ? LEN_W'(1) : vc_count_q[flit_vc_i] + 1'b1;
      end
      if (cut) begin
        done_q[msg_head] <= 1'b1;
        vc_open_q[flit_vc_i] <= 1'b0;
      end
      if (!link_up_i) begin
        vc_open_q <= '0;
      end
    end
  end

  csw_ingress_buf #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W       (FLIT_W),
      .PORT_ID      (0)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .link_up_i       (link_up_i),
      .rx_data_i       ('0),
      .rx_vc_i         (flit_vc_i),
      .store_i         (store),
      .store_head_i    (store_head),
      .store_open_i    (store_open),
      .store_zero_i    (1'b0),
      .store_poison_i  (1'b0),
      .clear_open_i    (clear_open),
      .link_flit_i     (link_flit),
      .last_slot_i     (last_slot),
      .drop_credit_i   (drop_credit),
      .open_flits_i    (open_flits),
      .alloc_slot_o    (alloc_slot),
      .err_free_valid_i(err_free),
      .err_free_slot_i (err_slot_i),
      .coh_free_valid_i(coh_free),
      .coh_free_slot_i (coh_slot_i),
      .coh_drop_valid_i(coh_drop),
      .coh_drop_slot_i (coh_drop_slot_i),
      .free_inc_o      (free_inc),
      .flit_next_o     (),
      .alloc_gnt_i     (alloc_gnt),
      .gnt_slot_i      (gnt_slot),
      .gnt_len_i       (gnt_len),
      .pf_valid_i      (pf_valid),
      .pf_slot_i       (pf_head_i),
      .pf_len_i        (pf_len),
      .gnt_pf_i        (gnt_pf),
      .fab_meta_o      (),
      .fab_data_o      (),
      .hdr_ordered_i   (1'b0),
      .hdr_vc_i        ('0),
      .hdr_entry_i     ('0),
      .hdr_lookup_i    (1'b0),
      .rel_route_i     (1'b0),
      .rel_slot_i      ('0),
      .rel_entry_i     ('0),
      .rel_voq_i       ('0),
      .hold_app_i      (1'b0),
      .app_slot_i      ('0),
      .app_voq_i       ('0),
      .job_partial_i   (1'b0),
      .job_slot_i      ('0),
      .partial_len_i   ('0),
      .voq_next_we_i   ('0),
      .voq_next_idx_i  ('{default: '0}),
      .voq_next_val_i  ('{default: '0}),
      .err_next_we_i   ('0),
      .err_next_idx_i  ('{default: '0}),
      .err_next_val_i  ('{default: '0}),
      .wait_next_we_i  (1'b0),
      .wait_next_idx_i ('0),
      .wait_next_val_i ('0),
      .msg_next_o      (),
      .msg_len_o       (),
      .msg_ordered_o   (),
      .msg_vc_o        (),
      .msg_entry_o     (),
      .msg_domain_o    (),
      .msg_dst_id_o    (),
      .msg_voq_o       (),
      .msg_lookup_o    (),
      .idle_i          (1'b0)
  );

  csw_ingress_buf_props #(
      .VCS_PER_CLASS(VCS_PER_CLASS)
  ) u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .link_up_i       (link_up_i),
      .rx_vc_i         (flit_vc_i),
      .store_i         (store),
      .drop_credit_i   (drop_credit),
      .alloc_slot_o    (alloc_slot),
      .err_free_valid_i(err_free),
      .err_free_slot_i (err_slot_i),
      .coh_free_valid_i(coh_free),
      .coh_free_slot_i (coh_slot_i),
      .coh_drop_valid_i(coh_drop),
      .coh_drop_slot_i (coh_drop_slot_i),
      .free_inc_o      (free_inc),
      .rd_valid_q      (u_buf.rd_valid_q),
      .rd_slot_q       (u_buf.rd_slot_q),
      .fast            (u_buf.fast),
      .pf_slot_i       (pf_head_i),
      .free_q          (u_buf.free_q),
      .open_q          (u_buf.open_q)
  );

  assign used = u_props.used_q;

  // Invariants that make the checks inductive
  logic [SLOTS-1:0] live, head_ok, chain_ok, read_ok, open_ok, vc_ok;
  logic [NUM_VCS-1:0] vc_state_ok;
  logic unique_ok, read_state_ok, alloc_ok;

  always_comb begin
    logic [PTR_W-1:0] h, n;
    logic [LEN_W-1:0] limit;
    logic [PTR_W-1:0] rd_slot;

    rd_slot = u_buf.rd_slot_q;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      live[s] = used[s] && !dead_q[s];
    end

    for (int unsigned s = 0; s < SLOTS; s++) begin
      h = head_q[s];
      n = u_buf.flit_next_q[s];
      limit = reading_q[s] ? read_links_q : links_q[h];

      // A waiting or open message's head is a live head, and the place of
      // each of its flits is at most the count linked so far
      head_ok[s] = !live[s] || reading_q[s] ||
          (used[h] && head_q[h] == h && pos_q[h] == '0 && !reading_q[h] && !dead_q[h] &&
           pos_q[s] <= links_q[h] && (pos_q[s] == '0) == (h == PTR_W'(s)) &&
           links_q[h] <= LEN_W'(MAX_PAYLOAD_FLITS));

      // Every flit but the last of its message links to the next one
      chain_ok[s] = !live[s] || pos_q[s] >= limit ||
          (used[n] && !dead_q[n] && reading_q[n] == reading_q[s] &&
           (reading_q[s] || head_q[n] == h) && pos_q[n] == pos_q[s] + 1'b1);

      // The message being read is read from its first unread flit
      read_ok[s] = !live[s] || !reading_q[s] ||
          (u_buf.rd_valid_q && pos_q[s] >= pos_q[rd_slot] && pos_q[s] <= read_links_q);

      // Open flits are those of a message whose tail has not arrived
      open_ok[s] = u_buf.open_q[s] == (live[s] && !reading_q[s] && !done_q[h]) &&
          (!u_buf.open_q[s] ||
           (vc_open_q[u_buf.slot_vc_q[s]] && vc_head_q[u_buf.slot_vc_q[s]] == h));

      vc_ok[s] = !used[s] || u_buf.slot_vc_q[s] == u_props.vc_q[s];
    end

    read_state_ok = !u_buf.rd_valid_q ||
        (used[rd_slot] && !dead_q[rd_slot] && reading_q[rd_slot] &&
         4'(pos_q[rd_slot]) + 4'(u_buf.rd_left_q) == 4'(read_links_q) &&
         read_links_q <= LEN_W'(MAX_PAYLOAD_FLITS));

    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic [PTR_W-1:0] vh, vl;
      logic [7:0] open_count;
      vh = vc_head_q[v];
      vl = vc_last_q[v];
      open_count = '0;
      for (int unsigned s = 0; s < SLOTS; s++) begin
        open_count += 8'(u_buf.open_q[s] && u_buf.slot_vc_q[s] == VC_IDX_W'(v));
      end
      vc_state_ok[v] = vc_open_q[v] ?
          (live[vh] && !reading_q[vh] && head_q[vh] == vh && !done_q[vh] &&
           u_buf.slot_vc_q[vh] == VC_IDX_W'(v) &&
           live[vl] && !reading_q[vl] && head_q[vl] == vh &&
           vc_count_q[v] != '0 && 32'(vc_count_q[v]) < MAX_MSG_FLITS &&
           pos_q[vl] == vc_count_q[v] - 1'b1 && links_q[vh] == pos_q[vl] &&
           open_count == 8'(vc_count_q[v])) :
          open_count == '0;
    end

    // No two live flits hold one place of one message
    unique_ok = 1'b1;
    for (int unsigned a = 0; a < SLOTS; a++) begin
      for (int unsigned b = a + 1; b < SLOTS; b++) begin
        if (live[a] && live[b] && reading_q[a] == reading_q[b] && pos_q[a] == pos_q[b] &&
            (reading_q[a] || head_q[a] == head_q[b])) begin
          unique_ok = 1'b0;
        end
      end
    end

    alloc_ok = u_buf.alloc_any_q == room_q &&
        (!u_buf.alloc_any_q || u_buf.free_q[u_buf.alloc_slot_q]);
  end

  always_comb begin
    if (rst_n && INVARIANTS) begin
      HeadsLive : assert (&head_ok);
      ChainsLinked : assert (&chain_ok);
      ReadInOrder : assert (&read_ok);
      ReadState : assert (read_state_ok);
      OpenMatches : assert (&open_ok);
      SlotVcKept : assert (&vc_ok);
      OpenMessages : assert (&vc_state_ok);
      PlacesUnique : assert (unique_ok);
      AllocAhead : assert (alloc_ok);
      // The shared checks' invariants again in immediate form, so that
      // induction can assume them in the cycle it steps from
      FreeMaskKept : assert (u_buf.free_q == ~used);
      OpenUsed : assert ((u_buf.open_q & ~used) == '0);
    end
  end

  logic unused;
  assign unused = ^{free_inc, cut};

endmodule
