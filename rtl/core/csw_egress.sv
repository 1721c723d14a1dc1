// Egress of one port
//
// Flits from the fabric queue per VC in the shared egress buffer, and one
// flit per cycle leaves on tx, picked by class weights and then round robin
// over the VCs that can send. A flit whose VC queue is empty can go straight
// from the fabric register to the tx register. A buffered flit is picked a
// cycle ahead and its RAM read fills a second stage, which generated messages
// share, so reads run back to back at full rate. A class that waits
// CRD_TIMEOUT ticks without sending or getting credit it can use stalls: it
// then picks as if it had credit, but only in the discard slots the port is
// given, and drops every flit it would send. The other classes go on. A
// header that stays short of credit while credit it could use keeps coming
// back gets a hold, which keeps that credit from the other classes until it
// starts. While a slice's DATA_ERR waits here, no data message of the VC
// queues starts, so that it reaches the requester ahead of a late completion.
`include "csw_assert.svh"

module csw_egress
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 512,
    parameter int unsigned PORT_ID = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // Reset of the tx register, asserted and released at clock edges
    input logic rst_pin_ni,
    input logic link_up_i,
    // Hold tx while the Completes of this port wait for their slices
    input logic cmp_hold_i,
    input logic tick_i,

    // Fabric
    input  fab_meta_t              fab_meta_i,
    input  logic      [FLIT_W-1:0] fab_data_i,
    output buf_crd_t               buf_crd_o,

    // Link tx
    output logic                   tx_valid_o,
    output logic      [FLIT_W-1:0] tx_data_o,
    output side_t                  tx_side_o,
    input  logic                   tx_crd_valid_i,
    input  crd_t                   tx_crd_i,
    output logic      [       5:0] egr_credit_o  [NUM_PORTS][NUM_CLASSES],
    input  csr_ctrl_t              csr_i,

    // Generated messages
    input  gen_msg_t       turn_msg_i,
    output logic           turn_ready_o,
    input  gen_msg_t       snp_msg_i   [NUM_SLICES],
    input  logic     [1:0] snp_cancel_i[NUM_SLICES],
    output logic           snp_pop_o   [NUM_SLICES],
    input  gen_msg_t       rsp_msg_i   [NUM_SLICES],
    output logic           rsp_ready_o [NUM_SLICES],

    // Credit stall: discard slot, responses for discarded messages out to
    // their ports and in from the other ports, room for one of them
    input  logic       stall_slot_i,
    output stall_rsp_t stall_rsp_o,
    input  stall_rsp_t stall_rsp_i,
    output logic       stall_room_o,
    output logic       stalled_o,

    // Reports
    output depart_t  depart_o,
    output err_evt_t err_o,
    output logic     tx_flit_o
);

  localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int unsigned VC_IDX_W = $clog2(NUM_VCS);

  // Class and number of each VC
  cls_e vc_cls[NUM_VCS];
  logic [VC_W-1:0] vc_num[NUM_VCS];

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc_const
    assign vc_cls[vc] = cls_e'(vc / VCS_PER_CLASS);
    assign vc_num[vc] = VC_W'(vc % VCS_PER_CLASS);
  end

  function automatic logic [VC_IDX_W-1:0] vc_index(logic [NUM_VCS-1:0] onehot);
    logic [VC_IDX_W-1:0] index;
    index = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      index |= onehot[vc] ? VC_IDX_W'(vc) : '0;
    end
    return index;
  endfunction

  // Incoming flit
  logic in_valid;
  hdr_t in_hdr;
  logic [LEN_W-1:0] in_len;
  logic [NUM_VCS-1:0] in_here;
  logic [VC_IDX_W-1:0] in_vc;

  assign in_valid = fab_meta_i.valid;
  assign in_hdr   = hdr_t'(fab_data_i[HDR_W-1:0]);
  assign in_len   = fab_meta_i.head ? in_hdr.len : '0;

  logic unused_in_hdr;
  assign unused_in_hdr = ^in_hdr;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_in_here
    assign in_here[vc] = in_valid && fab_meta_i.cls == vc_cls[vc] && fab_meta_i.vc == vc_num[vc];
  end

  assign in_vc = vc_index(in_here);

  // Open message per VC. rem_q counts the flits of the message open on tx
  // that have not gone yet, open_gen_q marks a generated one, and drain_q
  // one whose rest is being discarded after the link went down.
  logic [LEN_W-1:0] rem_d[NUM_VCS];
  logic [LEN_W-1:0] rem_q[NUM_VCS];
  logic [NUM_VCS-1:0] open_gen_d, open_gen_q;
  logic [NUM_VCS-1:0] drain_d, drain_q;
  logic [NUM_VCS-1:0] idle;
  logic [NUM_VCS-1:0] open_fabric;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_open
    assign idle[vc] = rem_q[vc] == '0;
    assign open_fabric[vc] = !idle[vc] && !open_gen_q[vc] && !drain_q[vc];
  end

  // Buffer
  logic [NUM_VCS-1:0] buf_push;
  logic [NUM_VCS-1:0] buf_pop;
  logic buf_pop_read;
  logic [FLIT_W-1:0] buf_read_data;
  logic [PORT_W-1:0] buf_read_src;
  logic [NUM_VCS-1:0] queued;
  logic [LEN_W-1:0] head_len[NUM_VCS];

  csw_egress_buf #(
      .NUM_VCS(NUM_VCS),
      .FLIT_W (FLIT_W)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (in_valid),
      .write_data_i(fab_data_i),
      .write_len_i (in_len),
      .write_src_i (fab_meta_i.src_port),
      .push_i      (buf_push),
      .pop_i       (buf_pop),
      .pop_read_i  (buf_pop_read),
      .read_data_o (buf_read_data),
      .read_src_o  (buf_read_src),
      .nonempty_o  (queued),
      .head_len_o  (head_len)
  );

  // Credit stall state per class, the timers are further down
  logic [NUM_CLASSES-1:0] stall_q;
  logic [NUM_CLASSES-1:0] stall_due_q;
  logic [NUM_CLASSES-1:0] start_pend_q;
  logic [NUM_CLASSES-1:0] waiting_q;
  err_evt_t report_hold_q;

  // Downstream credits
  logic pick;
  cls_e sel_cls;
  logic [LEN_W-1:0] reserve_add;
  logic reserve_sub;
  logic load;
  logic [NUM_VCS-1:0] spend;
  logic [NUM_VCS-1:0] pend;
  pool_e spend_pool;
  logic sb_valid_q;
  logic [NUM_VCS-1:0] sb_vc_q;
  side_t sb_side_q;
  logic [NUM_VCS-1:0] ded;
  logic [NUM_CLASSES-1:0][MAX_MSG_FLITS:0] room;
  logic [NUM_CLASSES-1:0][MAX_MSG_FLITS:0] room_new;
  logic [MAX_MSG_FLITS:0] room_keep;
  logic credit_overflow;

  csw_egress_credit #(
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .NUM_COPIES   (NUM_PORTS)
  ) u_credit (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .link_up_i    (link_up_i),
      .stall_i      (stall_q),
      .crd_valid_i  (tx_crd_valid_i),
      .crd_i        (tx_crd_i),
      .spend_i      (spend),
      .spend_pool_o (spend_pool),
      .pend_i       (pend),
      .reserve_add_i(reserve_add),
      .reserve_sub_i(reserve_sub),
      .ded_o        (ded),
      .room_o       (room),
      .room_keep_o  (room_keep),
      .egr_credit_o (egr_credit_o),
      .overflow_o   (credit_overflow)
  );

  // Generated messages
  logic [NUM_CLASSES-1:0] gen_offer;
  logic [NUM_CLASSES-1:0] gen_pending;
  logic gen_slice_data;
  gen_msg_t stall_msg;
  hdr_t gen_hdr[NUM_CLASSES];
  logic [VC_W-1:0] gen_vc[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] gen_take;

  csw_egress_gen #(
      .VCS_PER_CLASS(VCS_PER_CLASS)
  ) u_gen (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .turn_msg_i   (turn_msg_i),
      .turn_ready_o (turn_ready_o),
      .snp_msg_i    (snp_msg_i),
      .snp_cancel_i (snp_cancel_i),
      .snp_pop_o    (snp_pop_o),
      .rsp_msg_i    (rsp_msg_i),
      .rsp_ready_o  (rsp_ready_o),
      .stall_msg_i  (stall_msg),
      .stall_room_o (stall_room_o),
      .stall_flush_i(stall_q),
      .pending_o    (gen_pending),
      .slice_data_o (gen_slice_data),
      .vc_free_i    (idle),
      .ded_i        (ded),
      .room_i       (room_new),
      .req_o        (gen_offer),
      .hdr_o        (gen_hdr),
      .vc_o         (gen_vc),
      .take_i       (gen_take)
  );

  // Credit hold, at most one class at a time, and the room flag of the
  // longest data message waiting as a one-hot
  logic [NUM_CLASSES-1:0] hold_q;
  logic [MAX_MSG_FLITS:0] data_need_q;

  // Room mode per class, one-hot and registered, so the flags of the next
  // pick pass a single AND-OR
  logic [NUM_CLASSES-1:0] mode_plain_q;
  logic [NUM_CLASSES-1:0] mode_ones_q;
  logic [NUM_CLASSES-1:0] mode_keep_q;
  logic [NUM_CLASSES-1:0] mode_ded_q;
  logic [NUM_CLASSES-1:0] mode_data_q;

  // While a class's stall is due none of its headers fits, so only its open
  // messages go on. Clearing the room flags keeps the gate off the
  // head-length side of the fit and out of the arbiter, so that the deficit
  // round robin never picks a held header over a payload flit. A stalled
  // class needs no credit for its discards.
  //
  // A hold works on the same flags. A held data class starts a header only
  // once the room also covers the longest data message waiting, so that all
  // its waiting heads fit together and the VC round robin takes them in
  // turn. The other
  // classes keep one shared credit back while requests are held, because a
  // request needs one general credit and the others spend protected credit
  // first. Otherwise they start only on a dedicated credit.
  logic data_need_room;

  assign data_need_room = (room[CLS_DAT] & data_need_q) != '0;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      room_new[cls] = ({(MAX_MSG_FLITS + 1) {mode_plain_q[cls]}} & room[cls]) |
          {(MAX_MSG_FLITS + 1) {mode_ones_q[cls]}} |
          ({(MAX_MSG_FLITS + 1) {mode_keep_q[cls]}} & room_keep) |
          ({(MAX_MSG_FLITS + 1) {mode_ded_q[cls]}} & (MAX_MSG_FLITS + 1)'(1)) |
          ({(MAX_MSG_FLITS + 1) {mode_data_q[cls] && data_need_room}} & room[cls]);
    end
  end

  // Requests per VC. A header needs credit for its whole message.
  logic [NUM_VCS-1:0] read_req;
  logic [NUM_VCS-1:0] bypass_req;
  logic [NUM_VCS-1:0] bypass_take;
  logic [NUM_CLASSES-1:0] bypass_cls;
  logic [NUM_CLASSES-1:0] class_allow;
  logic [NUM_VCS-1:0] gen_payload_req;
  logic [NUM_VCS-1:0] discard_req;
  logic [NUM_VCS-1:0] head_short;

  // A message of len payload flits fits when the shared credit covers len
  // flits besides a held dedicated credit, or len + 1 without one.
  function automatic logic fits(logic [MAX_MSG_FLITS:0] room_flags, logic [LEN_W-1:0] len,
                                logic ded_held);
    logic [MAX_MSG_FLITS:0] need_len;
    logic ok;
    need_len = ded_held ? room_flags : room_flags >> 1;
    ok = 1'b0;
    for (int unsigned step = 0; step <= MAX_MSG_FLITS; step++) begin
      ok |= len == LEN_W'(step) && need_len[step];
    end
    return ok;
  endfunction

  // A slice's DATA_ERR is queued ahead of its read's late completion, so
  // holding every data header of the VC queues while one waits sends it
  // first. A stalled data class discards in any order. The hold is a
  // register, set further down.
  logic slice_err_hold_q;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_req
    logic head_fits;
    logic in_fits;
    logic start_ok;

    assign head_fits = fits(room_new[vc/VCS_PER_CLASS], head_len[vc], ded[vc]);
    assign in_fits = fits(room_new[vc/VCS_PER_CLASS], in_len, ded[vc]);
    assign start_ok = idle[vc] && !(vc_cls[vc] == CLS_DAT && slice_err_hold_q);

    assign read_req[vc] = queued[vc] && (open_fabric[vc] || (start_ok && head_fits));
    assign head_short[vc] = queued[vc] && idle[vc] && !head_fits;
    assign bypass_req[vc] = in_here[vc] && !queued[vc] && class_allow[vc/VCS_PER_CLASS] &&
        !stall_q[vc/VCS_PER_CLASS] &&
        ((open_fabric[vc] && !fab_meta_i.head) || (start_ok && fab_meta_i.head && in_fits));
    assign gen_payload_req[vc] = open_gen_q[vc];
    assign discard_req[vc] = drain_q[vc] && queued[vc];

    // A stalled class's flit never reaches tx past the read stage's discard
    `CSW_ASSERT(StalledNoBypass, !(bypass_take[vc] && stall_q[vc/VCS_PER_CLASS]))
  end

  // Discards go first and keep new sends out until the read stage is empty,
  // so a discarded tail and a tx tail never report in the same cycle. A
  // flit that arrives for a draining VC is queued and discarded from there,
  // which keeps the fabric input out of the discard pick.
  logic discard_any;
  logic discard_go;
  logic send_ok;
  logic [NUM_VCS-1:0] discard_gnt;
  logic [VC_IDX_W-1:0] unused_discard_idx;
  logic unused_discard_any;

  // A flit picked from the buffer or the generators reaches tx a cycle after
  // the pick, and it is shown even if the link went down in between, so a
  // header never leaves its queue without being shown.
  assign discard_any = discard_req != '0;
  assign discard_go = discard_any && !sb_valid_q;
  assign send_ok = link_up_i && !discard_any && !cmp_hold_i;

  // Discard slot use. In a used slot only the stalled classes that have
  // work and whose stall has been reported take part in the pick, and in
  // every other cycle only the classes that are not stalled. So every pick
  // of a used slot is a discard, decided from registers alone.
  logic [NUM_CLASSES-1:0] stall_ready;
  logic slot_use;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_stall_ready
    assign stall_ready[cls] = stall_q[cls] && !start_pend_q[cls] &&
        (waiting_q[cls] || open_gen_q[cls*VCS_PER_CLASS+:VCS_PER_CLASS] != '0);
  end

  assign slot_use = stall_slot_i && !report_hold_q.valid && stall_ready != '0;
  assign class_allow = slot_use ? stall_ready : ~stall_q;

  csw_prio_arb #(
      .N(NUM_VCS)
  ) u_discard_pick (
      .req_i(discard_req),
      .gnt_o(discard_gnt),
      .idx_o(unused_discard_idx),
      .any_o(unused_discard_any)
  );

  // Arbitration. The link state and drains gate the winner rather than the
  // requests, because link_up_i has a wide fan-out and arrives late.
  logic arb_valid;
  logic [NUM_CLASSES-1:0] arb_cls;
  logic arb_gen;
  logic [NUM_VCS-1:0] arb_vc;
  logic win_valid;
  logic [NUM_CLASSES-1:0] win_cls;
  logic win_gen;
  logic [NUM_VCS-1:0] win_vc;

  csw_egress_arb #(
      .VCS_PER_CLASS(VCS_PER_CLASS)
  ) u_arb (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .vc_req_i     (read_req | gen_payload_req),
      .gen_req_i    (gen_offer),
      .class_allow_i(class_allow),
      .weight_i     (csr_i.class_weight),
      .take_i       (send_ok),
      .bypass_cls_i (bypass_cls),
      .win_valid_o  (arb_valid),
      .win_cls_o    (arb_cls),
      .win_gen_o    (arb_gen),
      .win_vc_o     (arb_vc)
  );

  // Bypass. The arbiter sees only buffered and generated flits, all of them
  // from registers. A fabric flit goes straight to tx in a cycle in which
  // none of those can send and the read stage is empty (both would load the
  // tx register), so the arriving class, VC and length only select a flag.
  logic [NUM_CLASSES-1:0] class_can_send;
  logic send_any;
  logic bypass_free;

  // The arbiter's valid, formed straight from the requests so that the
  // bypass does not wait for the class pick
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_can_send
    logic [VCS_PER_CLASS-1:0] vc_send;
    assign vc_send = read_req[cls*VCS_PER_CLASS+:VCS_PER_CLASS] |
        gen_payload_req[cls*VCS_PER_CLASS+:VCS_PER_CLASS];
    assign class_can_send[cls] = vc_send != '0 || gen_offer[cls];
  end

  assign send_any = (class_can_send & class_allow) != '0;
  assign bypass_free = send_ok && !sb_valid_q && !send_any;
  assign bypass_take = bypass_free ? bypass_req : '0;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_bypass_cls
    assign bypass_cls[cls] = bypass_take[cls*VCS_PER_CLASS+:VCS_PER_CLASS] != '0;
  end

  assign win_valid = arb_valid && send_ok;
  assign win_cls = send_ok ? arb_cls : '0;
  assign win_gen = arb_gen && send_ok;
  assign win_vc = send_ok ? arb_vc : '0;

  assign gen_take = (win_valid && win_gen) ? win_cls : '0;

  // Selected VC and what it does
  logic [NUM_VCS-1:0] gen_vc_onehot;
  logic [NUM_VCS-1:0] sel_onehot;
  logic do_read;
  logic do_bypass;
  logic do_gen_payload;
  logic do_gen_header;
  logic do_discard;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_gen_vc
    assign gen_vc_onehot[vc] = gen_take[vc/VCS_PER_CLASS] && gen_vc[vc/VCS_PER_CLASS] == vc_num[vc];
  end

  logic [NUM_VCS-1:0] read_take;
  logic [NUM_VCS-1:0] discard_take;

  logic [NUM_VCS-1:0] pick_onehot;

  assign pick_onehot = discard_go ? discard_gnt : (win_vc | gen_vc_onehot);
  assign sel_onehot = pick_onehot | bypass_take;

  assign read_take = win_vc & read_req;
  assign discard_take = discard_go ? discard_gnt : '0;

  assign do_read = read_take != '0;
  assign do_bypass = bypass_take != '0;
  assign do_gen_payload = (win_vc & gen_payload_req) != '0;
  assign do_gen_header = win_valid && win_gen;
  assign do_discard = discard_take != '0;

  logic [VC_W-1:0] sel_num;
  logic [LEN_W-1:0] sel_rem;
  logic [LEN_W-1:0] sel_head_len;
  hdr_t sel_gen_hdr;
  logic sel_is_header;
  logic [LEN_W-1:0] sel_len;
  logic sel_last;
  side_t sel_side;

  // Fields of the arbiter's or the discard's VC, and of a bypassed flit.
  // The bypass takes its fields from the arriving flit, so that its late
  // select only gates them and stays out of the wide per-VC muxes.
  cls_e pick_cls;
  logic [VC_W-1:0] pick_num;
  logic [LEN_W-1:0] pick_rem;
  logic [LEN_W-1:0] in_rem;

  always_comb begin
    logic [CLS_W-1:0] cls_bits;
    cls_bits = '0;
    pick_num = '0;
    pick_rem = '0;
    sel_head_len = '0;
    in_rem = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      if (pick_onehot[vc]) begin
        cls_bits |= vc_cls[vc];
        pick_num |= vc_num[vc];
        pick_rem |= rem_q[vc];
        sel_head_len |= head_len[vc];
      end
      if (in_here[vc]) begin
        in_rem |= rem_q[vc];
      end
    end
    pick_cls = cls_e'(cls_bits);
  end

  assign sel_cls = do_bypass ? fab_meta_i.cls : pick_cls;
  assign sel_num = do_bypass ? fab_meta_i.vc : pick_num;
  assign sel_rem = do_bypass ? in_rem : pick_rem;

  assign sel_gen_hdr = gen_hdr[pick_cls];
  assign sel_is_header = do_gen_header || (do_read && pick_rem == '0) ||
      (do_bypass && fab_meta_i.head);
  assign sel_len = do_gen_header ? sel_gen_hdr.len : (do_read ? sel_head_len : in_len);
  assign sel_last = do_bypass ? fab_meta_i.last :
      (sel_is_header ? sel_len == '0 : pick_rem == LEN_W'(1));

  // A discard neither reserves nor releases shared credit
  assign pick = do_read || do_bypass || do_gen_payload || do_gen_header;
  assign reserve_add = (pick && sel_is_header && !slot_use) ? sel_len : '0;
  assign reserve_sub = pick && !sel_is_header && !slot_use;

  // The pool is named when the flit is loaded into the tx register
  always_comb begin
    sel_side.cls  = sel_cls;
    sel_side.vc   = sel_num;
    sel_side.last = sel_last;
    sel_side.pool = POOL_DED;
  end

  // Open message update
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_open_update
    always_comb begin
      rem_d[vc] = rem_q[vc];
      open_gen_d[vc] = open_gen_q[vc];
      drain_d[vc] = drain_q[vc];

      if (sel_onehot[vc]) begin
        if (pick && sel_is_header) begin
          rem_d[vc] = sel_len;
          open_gen_d[vc] = do_gen_header && sel_len != '0;
        end else if (pick || do_discard) begin
          rem_d[vc] = rem_q[vc] - 1'b1;
          if (rem_q[vc] == LEN_W'(1)) begin
            open_gen_d[vc] = 1'b0;
            drain_d[vc] = 1'b0;
          end
        end
      end

      // On link down a generated message just stops, and the rest of a
      // fabric message is drained from the buffer and the fabric.
      if (!link_up_i && rem_d[vc] != '0 && !drain_d[vc]) begin
        if (open_gen_d[vc]) begin
          rem_d[vc] = '0;
          open_gen_d[vc] = 1'b0;
        end else begin
          drain_d[vc] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        rem_q[vc] <= '0;
      end
      open_gen_q <= '0;
      drain_q <= '0;
    end else begin
      rem_q <= rem_d;
      open_gen_q <= open_gen_d;
      drain_q <= drain_d;
    end
  end

  // Buffer control
  assign buf_push = in_here & ~bypass_take;
  assign buf_pop = read_take | discard_take;
  assign buf_pop_read = do_read;

  // Read stage, for buffered and generated flits
  logic sb_valid_d;
  logic sb_gen_d, sb_gen_q;
  logic sb_void_q;
  logic sb_header_d, sb_header_q;
  side_t sb_side_d;
  hdr_t sb_hdr_d, sb_hdr_q;
  logic [LEN_W-1:0] sb_len_q;

  assign sb_valid_d = do_read || do_gen_payload || do_gen_header;
  assign sb_gen_d = do_gen_payload || do_gen_header;
  assign sb_header_d = sel_is_header;
  assign sb_side_d = sel_side;
  assign sb_hdr_d = do_gen_header ? sel_gen_hdr : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_valid_q <= 1'b0;
      sb_gen_q <= 1'b0;
      sb_void_q <= 1'b0;
      sb_header_q <= 1'b0;
      sb_vc_q <= '0;
      sb_side_q <= '0;
      sb_hdr_q <= '0;
      sb_len_q <= '0;
    end else begin
      sb_valid_q <= sb_valid_d;
      if (sb_valid_d) begin
        sb_gen_q <= sb_gen_d;
        sb_void_q <= slot_use;
        sb_header_q <= sb_header_d;
        // A discard spends nothing, so its VC is kept as zero
        sb_vc_q <= slot_use ? '0 : sel_onehot;
        sb_side_q <= sb_side_d;
        sb_hdr_q <= sb_hdr_d;
        sb_len_q <= sel_len;
      end
    end
  end

  // Tx register load
  logic [FLIT_W-1:0] load_data;
  side_t load_side;
  logic load_header;
  logic [PORT_W-1:0] load_src;
  hdr_t load_hdr;
  logic load_void;

  // A discarded flit is loaded but neither shown nor spent
  assign load = do_bypass || sb_valid_q;
  assign load_void = sb_valid_q ? sb_void_q : slot_use;

  // The read-stage flit lowers the credit seen by the next pick whether or
  // not the link is up, which keeps link_up_i out of the front of the pick.
  // Nothing is picked while the link is down.
  assign pend = sb_valid_q ? sb_vc_q : '0;
  assign spend = link_up_i ? (sb_valid_q ? sb_vc_q : (slot_use ? '0 : bypass_take)) : '0;

  // A bypass only happens with the read stage empty, so the data mux is
  // steered by the read stage alone, and the data register also takes fabric
  // flits that go to the buffer. Neither waits for the tx pick.
  always_comb begin
    if (!sb_valid_q) begin
      load_data = fab_data_i;
      load_side = sel_side;
      load_header = sel_is_header;
      load_src = fab_meta_i.src_port;
    end else if (sb_gen_q) begin
      load_data = '0;
      load_data[HDR_W-1:0] = sb_hdr_q;
      load_side = sb_side_q;
      load_header = sb_header_q;
      load_src = PORT_W'(PORT_ID);
    end else begin
      load_data = buf_read_data;
      load_side = sb_side_q;
      load_header = sb_header_q;
      load_src = buf_read_src;
    end
    load_side.pool = spend_pool;
  end

  assign load_hdr = hdr_t'(load_data[HDR_W-1:0]);

  logic tx_valid_q;
  logic [FLIT_W-1:0] tx_data_q;
  side_t tx_side_q;
  logic tx_header_q;

  // Every flit picked while the link was up is shown, and discards are not.
  // The pin registers clear synchronously so that tx changes only at clock
  // edges, also when the reset falls between them.
  always_ff @(posedge clk_i) begin
    if (!rst_pin_ni) begin
      tx_valid_q <= 1'b0;
      tx_side_q  <= '0;
    end else begin
      tx_valid_q <= load && !load_void;
      if (load) begin
        tx_side_q <= load_side;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tx_header_q <= 1'b0;
    end else if (load) begin
      tx_header_q <= load_header;
    end
  end

  always_ff @(posedge clk_i) begin
    if (sb_valid_q || in_valid) begin
      tx_data_q <= load_data;
    end
  end

  assign tx_valid_o = tx_valid_q;
  assign tx_data_o  = tx_data_q;
  assign tx_side_o  = tx_side_q;
  assign tx_flit_o  = tx_valid_q;

  // Header of each open data message, for its departure
  hdr_t keep_hdr_d[VCS_PER_CLASS];
  hdr_t keep_hdr_q[VCS_PER_CLASS];
  logic [PORT_W-1:0] keep_src_d[VCS_PER_CLASS];
  logic [PORT_W-1:0] keep_src_q[VCS_PER_CLASS];

  always_comb begin
    keep_hdr_d = keep_hdr_q;
    keep_src_d = keep_src_q;
    for (int unsigned vc = 0; vc < VCS_PER_CLASS; vc++) begin
      if (load && load_header && !load_side.last && load_side.cls == CLS_DAT &&
          load_side.vc == VC_W'(vc)) begin
        keep_hdr_d[vc] = load_hdr;
        keep_src_d[vc] = load_src;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < VCS_PER_CLASS; vc++) begin
        keep_hdr_q[vc] <= '0;
        keep_src_q[vc] <= '0;
      end
    end else begin
      keep_hdr_q <= keep_hdr_d;
      keep_src_q <= keep_src_d;
    end
  end

  // Departure report. A discarded tail reports too, so that ordering
  // counts still drain after a link down.
  logic load_tail;
  logic discard_tail;
  logic [VC_W-1:0] depart_num;
  depart_t depart_d, depart_q;

  assign load_tail = load && load_side.last;
  assign discard_tail = do_discard && pick_rem == LEN_W'(1);
  assign depart_num = load_tail ? load_side.vc : pick_num;

  always_comb begin
    depart_d.valid = load_tail || discard_tail;
    depart_d.egr_port = PORT_W'(PORT_ID);
    if (load_tail && load_header) begin
      depart_d.src_port = load_src;
      depart_d.hdr = load_hdr;
    end else begin
      depart_d.src_port = '0;
      depart_d.hdr = '0;
      for (int unsigned vc = 0; vc < VCS_PER_CLASS; vc++) begin
        if (depart_num == VC_W'(vc)) begin
          depart_d.src_port = keep_src_q[vc];
          depart_d.hdr = keep_hdr_q[vc];
        end
      end
    end
  end

  // Buffer credit for every flit that leaves the buffer or skips it
  buf_crd_t buf_crd_d, buf_crd_q;

  always_comb begin
    buf_crd_d.valid = do_read || do_bypass || do_discard;
    buf_crd_d.cls = sel_cls;
    buf_crd_d.vc = sel_num;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      depart_q  <= '0;
      buf_crd_q <= '0;
    end else begin
      depart_q  <= depart_d;
      buf_crd_q <= buf_crd_d;
    end
  end

  assign depart_o  = depart_q;
  assign buf_crd_o = buf_crd_q;

  // Credit-stall timers, one per class. A class's timer counts ticks while
  // the class has something waiting here, sends nothing on tx and gets no
  // credit that names it or that it may spend. The compare is registered.
  // A shared credit restarts every class that may spend it, because a
  // message waiting for several credits can watch single-flit messages of
  // other classes take each one as it comes back from a live partner.
  logic [15:0] crd_timeout_q;
  logic [15:0] stall_count_q[NUM_CLASSES];
  logic [NUM_CLASSES-1:0] class_restart;
  logic [NUM_CLASSES-1:0] class_fire;
  logic [NUM_CLASSES-1:0] quiet;
  logic [NUM_CLASSES-1:0] stall_due_d;
  logic [NUM_CLASSES-1:0] stall_d;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_stall_timer
    localparam logic [NUM_VCS-1:0] CLASS_VCS =
        NUM_VCS'(((1 << VCS_PER_CLASS) - 1) << (cls * VCS_PER_CLASS));

    logic credit_here;
    logic tx_here;
    logic read_here;

    assign credit_here = tx_crd_valid_i && (tx_crd_i.cls == cls_e'(cls) ||
        tx_crd_i.pool == POOL_GEN || (tx_crd_i.pool == POOL_PROT && cls != int'(CLS_REQ)));
    assign tx_here = tx_valid_q && tx_side_q.cls == cls_e'(cls);
    assign read_here = sb_valid_q && sb_side_q.cls == cls_e'(cls);
    assign class_restart[cls] = !link_up_i || stall_q[cls] || cmp_hold_i || !waiting_q[cls] ||
        credit_here || tx_here;
    assign class_fire[cls] = tick_i && !class_restart[cls] && crd_timeout_q != '0 &&
        stall_count_q[cls] >= crd_timeout_q;

    // A firing makes the stall due. The class then starts nothing new and
    // stalls once nothing of it is open or on its way to tx, unless its
    // timer restarts first. The link going down ends a stall.
    assign quiet[cls] = (idle & CLASS_VCS) == CLASS_VCS && !read_here && !tx_here;
    assign stall_due_d[cls] = stall_due_q[cls] ? !class_restart[cls] && !quiet[cls] :
        class_fire[cls];
    assign stall_d[cls] = link_up_i &&
        (stall_q[cls] || (stall_due_q[cls] && !class_restart[cls] && quiet[cls]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stall_count_q[cls] <= '0;
        waiting_q[cls] <= 1'b0;
      end else begin
        waiting_q[cls] <= (queued & CLASS_VCS) != '0 || gen_pending[cls];
        if (class_restart[cls]) begin
          stall_count_q[cls] <= '0;
        end else if (tick_i && stall_count_q[cls] != '1) begin
          stall_count_q[cls] <= stall_count_q[cls] + 1'b1;
        end
      end
    end
  end

  // Hold for a slice's DATA_ERR
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slice_err_hold_q <= 1'b0;
    end else begin
      slice_err_hold_q <= gen_slice_data && !stall_d[CLS_DAT];
    end
  end

  // Credit hold. Each VC and each class's generated-message slot counts the
  // credits returned that its class could spend while its header waits short
  // of credit. A slot whose count reaches HOLD_CREDITS arms its class, and
  // one armed class at a time, in round robin, is held. The hold ends when a
  // header of the class is on tx, when the class has nothing waiting, when its
  // stall is due, and on link down, so a class whose partner has gone quiet
  // holds the others no longer than its own stall timer.
  localparam int unsigned HOLD_CREDITS = 8;
  localparam int unsigned HOLD_W = $clog2(HOLD_CREDITS + 1);
  localparam int unsigned HOLD_SLOTS = NUM_VCS + NUM_CLASSES;

  logic [HOLD_SLOTS-1:0] slot_wait_d, slot_wait_q;
  logic [HOLD_SLOTS-1:0] slot_short_d, slot_short_q;
  logic [HOLD_SLOTS-1:0] slot_armed;
  logic [HOLD_W-1:0] hold_count_q[HOLD_SLOTS];
  logic [NUM_CLASSES-1:0] usable;
  logic [NUM_CLASSES-1:0] hold_armed;
  logic [NUM_CLASSES-1:0] hold_pick;
  logic [NUM_CLASSES-1:0] hold_d;
  logic hold_engage;
  logic hold_started;
  logic hold_end;
  logic [$clog2(NUM_CLASSES)-1:0] unused_hold_idx;
  logic unused_hold_any;

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_hold_class
    localparam logic [HOLD_SLOTS-1:0] CLASS_SLOTS = HOLD_SLOTS'(
        (((1 << VCS_PER_CLASS) - 1) << (cls * VCS_PER_CLASS)) | (1 << (NUM_VCS + cls)));

    assign usable[cls] = tx_crd_valid_i && (tx_crd_i.pool == POOL_GEN ||
        (tx_crd_i.pool == POOL_PROT && cls != int'(CLS_REQ)) ||
        (tx_crd_i.pool == POOL_DED && tx_crd_i.cls == cls_e'(cls)));
    assign slot_wait_d[NUM_VCS+cls] = gen_pending[cls];
    assign slot_short_d[NUM_VCS+cls] = gen_pending[cls] && !gen_offer[cls];
    assign hold_armed[cls] = (slot_armed & CLASS_SLOTS) != '0 && !stall_q[cls] && !stall_due_q[cls];
  end

  assign slot_wait_d[NUM_VCS-1:0]  = queued & idle;
  assign slot_short_d[NUM_VCS-1:0] = head_short;

  // Longest data message waiting, len + 1 flits. A generated one counts as
  // the longest possible, since only the picked generated head is seen here.
  logic [$clog2(MAX_MSG_FLITS + 1)-1:0] data_need;
  logic [MAX_MSG_FLITS:0] data_need_d;

  always_comb begin
    data_need = '0;
    for (int unsigned vc = 0; vc < VCS_PER_CLASS; vc++) begin
      if (slot_wait_d[int'(CLS_DAT)*VCS_PER_CLASS+vc] &&
          head_len[int'(CLS_DAT)*VCS_PER_CLASS+vc] >= LEN_W'(data_need)) begin
        data_need = $bits(data_need)'(head_len[int'(CLS_DAT)*VCS_PER_CLASS+vc]) + 1'b1;
      end
    end
    if (gen_pending[CLS_DAT]) begin
      data_need = $bits(data_need)'(MAX_MSG_FLITS);
    end
    data_need_d = (MAX_MSG_FLITS + 1)'(1) << data_need;
  end

  // Room mode of the next cycle, by the priority stalled, due, held
  logic [NUM_CLASSES-1:0] mode_plain_d;
  logic [NUM_CLASSES-1:0] mode_ones_d;
  logic [NUM_CLASSES-1:0] mode_keep_d;
  logic [NUM_CLASSES-1:0] mode_ded_d;
  logic [NUM_CLASSES-1:0] mode_data_d;

  always_comb begin
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      logic free;
      free = !stall_d[cls] && !stall_due_d[cls];
      mode_ones_d[cls] = stall_d[cls];
      mode_data_d[cls] = free && hold_d[cls] && cls == int'(CLS_DAT);
      mode_keep_d[cls] = free && !hold_d[cls] && hold_d[CLS_REQ];
      mode_ded_d[cls] = free && !hold_d[cls] && !hold_d[CLS_REQ] && hold_d != '0;
      mode_plain_d[cls] = free && (hold_d == '0 || (hold_d[cls] && cls != int'(CLS_DAT)));
    end
  end

  for (genvar slot = 0; slot < HOLD_SLOTS; slot++) begin : g_hold_count
    localparam int unsigned SLOT_CLS = slot < NUM_VCS ? slot / VCS_PER_CLASS : slot - NUM_VCS;

    assign slot_armed[slot] = hold_count_q[slot] == HOLD_W'(HOLD_CREDITS) && slot_short_q[slot];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_count_q[slot] <= '0;
      end else if (!link_up_i || !slot_wait_q[slot]) begin
        hold_count_q[slot] <= '0;
      end else if (usable[SLOT_CLS] && slot_short_q[slot] &&
                   hold_count_q[slot] != HOLD_W'(HOLD_CREDITS)) begin
        hold_count_q[slot] <= hold_count_q[slot] + 1'b1;
      end
    end
  end

  assign hold_engage = hold_q == '0 && link_up_i && hold_armed != '0;

  csw_rr_arb #(
      .N(NUM_CLASSES)
  ) u_hold_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (hold_engage ? hold_armed : '0),
      .update_i(hold_engage),
      .gnt_o   (hold_pick),
      .idx_o   (unused_hold_idx),
      .any_o   (unused_hold_any)
  );

  // The hold ends on a header of the class on tx, so that it stays off the
  // pick. One that was picked before the hold can end it early, and the
  // class is then armed again.
  assign hold_started = tx_valid_q && tx_header_q && hold_q[tx_side_q.cls];
  assign hold_end = !link_up_i || hold_started ||
      (hold_q & (stall_due_q | stall_q | ~waiting_q)) != '0;
  assign hold_d = hold_end ? '0 : (hold_q | hold_pick);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_wait_q <= '0;
      slot_short_q <= '0;
      hold_q <= '0;
      data_need_q <= '0;
      mode_plain_q <= '1;
      mode_ones_q <= '0;
      mode_keep_q <= '0;
      mode_ded_q <= '0;
      mode_data_q <= '0;
    end else begin
      slot_wait_q <= slot_wait_d;
      slot_short_q <= slot_short_d;
      hold_q <= hold_d;
      data_need_q <= data_need_d;
      mode_plain_q <= mode_plain_d;
      mode_ones_q <= mode_ones_d;
      mode_keep_q <= mode_keep_d;
      mode_ded_q <= mode_ded_d;
      mode_data_q <= mode_data_d;
    end
  end

  // Reports, one per cycle on err_o. An overflow goes out at once. A
  // discard that meets it waits in the hold, and no slot is used until the
  // hold is empty. A stall event waits for a cycle with neither, and its
  // class uses no slot before, so the event comes ahead of its discards.
  // Each message that came through the fabric and is discarded is logged
  // with its header, and a request or snoop gets the error response of a
  // head timeout on the port it arrived on.
  logic load_gen;
  logic load_void_header;
  err_evt_t void_report;
  logic [NUM_CLASSES-1:0] start_take;
  logic [NUM_CLASSES-1:0] start_pend_d;
  err_evt_t report_hold_d;
  logic stalled_q;
  err_evt_t err_d, err_q;
  stall_rsp_t stall_rsp_d, stall_rsp_q;

  assign load_gen = sb_valid_q && sb_gen_q;
  assign load_void_header = load && load_void && load_header && !load_gen;

  always_comb begin
    void_report = '0;
    void_report.valid = load_void_header;
    void_report.port = PORT_W'(PORT_ID);
    void_report.etype = ERR_CRD_STALL;
    void_report.cls = load_side.cls;
    void_report.hdr = load_hdr;
  end

  always_comb begin
    err_d = '0;
    err_d.port = PORT_W'(PORT_ID);
    start_take = '0;
    report_hold_d = report_hold_q;
    if (credit_overflow) begin
      err_d.valid = 1'b1;
      err_d.etype = ERR_CRD_OVERFLOW;
      if (load_void_header) begin
        report_hold_d = void_report;
      end
    end else if (report_hold_q.valid) begin
      err_d = report_hold_q;
      report_hold_d = '0;
    end else if (load_void_header) begin
      err_d = void_report;
    end else begin
      for (int cls = NUM_CLASSES - 1; cls >= 0; cls--) begin
        if (start_pend_q[cls]) begin
          err_d.valid = 1'b1;
          err_d.etype = ERR_CRD_STALL;
          err_d.cls = cls_e'(cls);
          start_take = '0;
          start_take[cls] = 1'b1;
        end
      end
    end
  end

  assign start_pend_d = (start_pend_q & ~start_take) | (stall_d & ~stall_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crd_timeout_q <= CSR_CTRL_RESET.crd_timeout;
      stall_due_q <= '0;
      stall_q <= '0;
      stalled_q <= 1'b0;
      start_pend_q <= '0;
      report_hold_q <= '0;
      err_q <= '0;
    end else begin
      crd_timeout_q <= csr_i.crd_timeout;
      stall_due_q <= stall_due_d;
      stall_q <= stall_d;
      stalled_q <= stall_d != '0;
      start_pend_q <= start_pend_d;
      report_hold_q <= report_hold_d;
      err_q <= err_d;
    end
  end

  assign stalled_o = stalled_q;

  // The top ORs the responses of every port, so an idle one is all zero
  logic stall_rsp_valid;

  assign stall_rsp_valid = load_void_header && load_side.cls inside {CLS_REQ, CLS_SNP};

  always_comb begin
    stall_rsp_d = '0;
    stall_rsp_d.valid = 1'b1;
    stall_rsp_d.port = load_src;
    stall_rsp_d.hdr.src_id = NODE_SWITCH;
    stall_rsp_d.hdr.dst_id = load_hdr.src_id;
    stall_rsp_d.hdr.txn_id = load_hdr.txn_id;
    stall_rsp_d.hdr.addr = load_hdr.addr;
    stall_rsp_d.hdr.orig_id = load_hdr.orig_id;
    stall_rsp_d.hdr.status = ST_TIMEOUT;
    if (load_side.cls == CLS_SNP) begin
      stall_rsp_d.cls = CLS_RSP;
      stall_rsp_d.hdr.opcode = OP_RSP_ERR;
      stall_rsp_d.hdr.agent_mask = '1;
    end else if (load_hdr.opcode == OP_CLEAN_EVICT) begin
      stall_rsp_d.cls = CLS_RSP;
      stall_rsp_d.hdr.opcode = OP_CMP_ERR;
    end else begin
      stall_rsp_d.cls = CLS_DAT;
      stall_rsp_d.hdr.opcode = OP_DATA_ERR;
      stall_rsp_d.hdr.len = LEN_W'(line_flits(FLIT_W));
    end
    if (!stall_rsp_valid) begin
      stall_rsp_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_rsp_q <= '0;
    end else begin
      stall_rsp_q <= stall_rsp_d;
    end
  end

  assign stall_rsp_o = stall_rsp_q;

  // Responses from the other ports for messages that came in here. Those of
  // a class stalled here are flushed, since they would be discarded.
  assign stall_msg.valid = stall_rsp_i.valid && stall_rsp_i.port == PORT_W'(PORT_ID);
  assign stall_msg.cls = stall_rsp_i.cls;
  assign stall_msg.hdr = stall_rsp_i.hdr;

  assign err_o = err_q;

  // Only the class weights are used here
  logic unused_csr;
  assign unused_csr = ^{csr_i.age_limit, csr_i.head_timeout, csr_i.trk_timeout};

  // Hold checks
  logic hold_other_header;

  assign hold_other_header = pick && sel_is_header && !slot_use && hold_q != '0 &&
      !hold_q[CLS_REQ] && !hold_q[sel_cls];

  `CSW_ASSERT(HoldOneHot, $onehot0(hold_q))
  `CSW_ASSERT(RoomModeStall, mode_ones_q == stall_q)
  `CSW_ASSERT(RoomModeDue,
              (mode_plain_q | mode_keep_q | mode_ded_q | mode_data_q) == ~(stall_q | stall_due_q))

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_mode_check
    `CSW_ASSERT(
        RoomModeOne, $onehot0(
        {mode_plain_q[cls], mode_ones_q[cls], mode_keep_q[cls], mode_ded_q[cls], mode_data_q[cls]}))
  end
  `CSW_ASSERT(HoldNotStalled, (hold_q & stall_q) == '0)
  `CSW_ASSERT(HoldDedicatedOnly, hold_other_header |-> ded[vc_index(sel_onehot)] && sel_len == '0)

  // Stall checks
  `CSW_ASSERT(StallStartsIdle, ((stall_d & ~stall_q) & ~quiet) == '0)
  `CSW_ASSERT(StallShowsNothing, tx_valid_q |-> !stall_q[tx_side_q.cls])
  `CSW_ASSERT(StallDueNoHeader, pick && sel_is_header |-> !stall_due_q[sel_cls])
  `CSW_ASSERT(StallDueNotStalled, (stall_due_q & stall_q) == '0)
  `CSW_ASSERT(DiscardOnlyStalled, pick |-> stall_q[sel_cls] == slot_use)
  `CSW_ASSERT(DiscardAfterEvent, pick && slot_use |-> !start_pend_q[sel_cls])
  `CSW_ASSERT(HoldFreeForDiscard, load_void_header |-> !report_hold_q.valid)
  `CSW_ASSERT(StallResponseOnlyStalled, stall_rsp_d.valid |-> stall_q != '0)
  `CSW_ASSERT(StallResponseIdleZero, !stall_rsp_q.valid |-> stall_rsp_q == '0)

  // Checks
  `CSW_ASSERT_INIT(
      ParamCheck,
      NUM_PORTS >= 8 && NUM_PORTS <= MAX_PORTS && PORT_ID < NUM_PORTS && VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && (FLIT_W == 256 || FLIT_W == 512))

  `CSW_ASSERT(FabricForThisPort, in_valid |-> fab_meta_i.dst_port == PORT_W'(PORT_ID))
  `CSW_ASSERT(FabricVcInRange, in_valid |-> in_here != '0)
  `CSW_ASSERT(FabricPayloadOnlyData,
              in_valid && fab_meta_i.head && in_hdr.len != '0 |-> fab_meta_i.cls == CLS_DAT)
  `CSW_ASSERT(OneSelect, $onehot0(sel_onehot))
  `CSW_ASSERT(OneAction, $onehot0({do_read, do_bypass, do_gen_payload, do_gen_header, do_discard}))
  `CSW_ASSERT(OneTxLoad, !(do_bypass && sb_valid_q))
  `CSW_ASSERT(BypassAlone, do_bypass |-> !arb_valid && $onehot(bypass_take))
  `CSW_ASSERT(SendAnyIsValid, send_any == arb_valid)
  `CSW_ASSERT(
      BypassFieldsMatch,
      do_bypass |-> (fab_meta_i.head == (in_rem == '0)) && fab_meta_i.last == (fab_meta_i.head ? in_len == '0 : in_rem == LEN_W'(1)))
  `CSW_ASSERT(HeaderOnIdleVc, pick && sel_is_header |-> sel_rem == '0)
  `CSW_ASSERT(SliceErrFirst,
              (do_read || do_bypass) && sel_is_header && sel_cls == CLS_DAT |-> !slice_err_hold_q)
  `CSW_ASSERT(HeaderLenMatches, sb_valid_q && !sb_gen_q && sb_header_q |-> load_hdr.len == sb_len_q)
  `CSW_ASSERT(DiscardOnlyOpen, do_discard |-> sel_rem != '0)
  `CSW_ASSERT(LoadPickedWhileUp, load |-> link_up_i || sb_valid_q && $past(link_up_i))
  `CSW_ASSERT(DepartOneSource, !(load_tail && discard_tail))
  `CSW_ASSERT(GenOnFreeVc, do_gen_header |-> sel_rem == '0)
  `CSW_ASSERT(OpenFlagsConsistent,
              ((open_gen_q | drain_q) & idle) == '0 && (open_gen_q & drain_q) == '0)

`ifndef SYNTHESIS
  // Fabric flits of a VC come header first and contiguous
  logic [LEN_W-1:0] arrive_rem_q;
  logic [VC_IDX_W-1:0] arrive_vc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrive_rem_q <= '0;
      arrive_vc_q  <= '0;
    end else if (in_valid) begin
      if (fab_meta_i.head) begin
        arrive_rem_q <= in_len;
        arrive_vc_q  <= in_vc;
      end else begin
        arrive_rem_q <= arrive_rem_q - 1'b1;
      end
    end
  end

  `CSW_ASSERT(ArriveContiguous,
              arrive_rem_q != '0 |-> in_valid && !fab_meta_i.head && in_vc == arrive_vc_q)
  `CSW_ASSERT(ArriveHeaderFirst, in_valid && arrive_rem_q == '0 |-> fab_meta_i.head)
  `CSW_ASSERT(
      ArriveLast,
      in_valid |-> fab_meta_i.last == (fab_meta_i.head ? in_len == '0 : arrive_rem_q == LEN_W'(1)))

  // Tx flits of a VC are whole messages, never interleaved. Flits shown in
  // the cycle after the link was down belong to the old link and are left out.
  logic [LEN_W-1:0] tx_rem_q[NUM_VCS];
  logic check_up_q;
  logic [NUM_VCS-1:0] tx_here;
  logic [VC_IDX_W-1:0] tx_vc;
  hdr_t tx_hdr;

  assign tx_hdr = hdr_t'(tx_data_q[HDR_W-1:0]);

  logic unused_tx_hdr;
  assign unused_tx_hdr = ^tx_hdr;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_tx_here
    assign tx_here[vc] = tx_valid_q && tx_side_q.cls == vc_cls[vc] && tx_side_q.vc == vc_num[vc];
  end
  assign tx_vc = vc_index(tx_here);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_up_q <= 1'b0;
    end else begin
      check_up_q <= link_up_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        tx_rem_q[vc] <= '0;
      end
    end else if (!link_up_i || !check_up_q) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        tx_rem_q[vc] <= '0;
      end
    end else if (tx_valid_q) begin
      if (tx_rem_q[tx_vc] == '0) begin
        tx_rem_q[tx_vc] <= tx_hdr.len;
      end else begin
        tx_rem_q[tx_vc] <= tx_rem_q[tx_vc] - 1'b1;
      end
    end
  end

  `CSW_ASSERT(TxVcInRange, tx_valid_q |-> tx_here != '0)
  `CSW_ASSERT(
      TxLastMatches,
      tx_valid_q && link_up_i && check_up_q |-> tx_side_q.last == (tx_rem_q[tx_vc] == '0 ? tx_hdr.len == '0 : tx_rem_q[tx_vc] == LEN_W'(1)))
`endif

endmodule
