// Error queue, error responses and error events of one ingress
//
// Messages that need an error response or a logged header wait in two lists
// linked through the buffer: one filled from the rx path, one from head
// timeouts. A job takes the head of a list, reads its header from a copy of
// the headers kept beside the buffer, logs it and sends the response to the
// turnaround output, then frees the message flit by flit. Because the lists
// live in the buffer they can never overflow, and a slow turnaround only keeps
// their flits and credits, which holds back the link partner.
`include "csw_assert.svh"

module csw_ingress_err
  import csw_pkg::*;
#(
    parameter int unsigned FLIT_W  = 512,
    parameter int unsigned PORT_ID = 0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // header copy, written with every stored header
    input  logic                      hdr_we_i,
    input  logic     [IBUF_PTR_W-1:0] hdr_waddr_i,
    input  hdr_t                      hdr_wdata_i,
    // jobs from the rx path and from head timeouts
    input  logic                      rx_job_valid_i,
    input  logic     [IBUF_PTR_W-1:0] rx_job_slot_i,
    input  err_e                      rx_job_type_i,
    // the job's event is logged here rather than on the rx path
    input  logic                      rx_job_log_i,
    input  logic                      tmo_job_valid_i,
    input  logic     [IBUF_PTR_W-1:0] tmo_job_slot_i,
    // buffer lists
    input  logic     [IBUF_PTR_W-1:0] msg_next_i     [IBUF_DEPTH],
    input  logic     [IBUF_PTR_W-1:0] flit_next_i    [IBUF_DEPTH],
    input  logic     [     LEN_W-1:0] msg_len_i      [IBUF_DEPTH],
    output logic     [           1:0] next_we_o,
    output logic     [IBUF_PTR_W-1:0] next_idx_o     [         2],
    output logic     [IBUF_PTR_W-1:0] next_val_o     [         2],
    output logic                      free_valid_o,
    output logic     [IBUF_PTR_W-1:0] free_slot_o,
    // events and responses
    input  err_evt_t                  rx_err_i,
    output err_evt_t                  err_o,
    output gen_msg_t                  turn_msg_o,
    input  logic                      turn_ready_i,
    output logic                      busy_o
);

  localparam int unsigned LINE_FLITS = line_flits(FLIT_W);
  localparam int unsigned RX_LIST = 0;
  localparam int unsigned TMO_LIST = 1;
  localparam int unsigned NUM_LISTS = 2;

  // Job type per header slot
  err_e job_type_q[IBUF_DEPTH];
  logic job_log_q [IBUF_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        job_type_q[s] <= ERR_UNROUTABLE;
        job_log_q[s]  <= 1'b0;
      end
    end else begin
      if (rx_job_valid_i) begin
        job_type_q[rx_job_slot_i] <= rx_job_type_i;
        job_log_q[rx_job_slot_i]  <= rx_job_log_i || rx_job_type_i != ERR_UNROUTABLE;
      end
      if (tmo_job_valid_i) begin
        job_type_q[tmo_job_slot_i] <= ERR_HEAD_TIMEOUT;
        job_log_q[tmo_job_slot_i]  <= 1'b1;
      end
    end
  end

  // Lists
  logic list_valid_d[NUM_LISTS], list_valid_q[NUM_LISTS];
  logic [IBUF_PTR_W-1:0] list_head_d[NUM_LISTS], list_head_q[NUM_LISTS];
  logic [IBUF_PTR_W-1:0] list_tail_d[NUM_LISTS], list_tail_q[NUM_LISTS];
  logic list_append[NUM_LISTS];
  logic [IBUF_PTR_W-1:0] list_slot[NUM_LISTS];
  logic list_pop[NUM_LISTS];

  assign list_append[RX_LIST] = rx_job_valid_i;
  assign list_slot[RX_LIST] = rx_job_slot_i;
  assign list_append[TMO_LIST] = tmo_job_valid_i;
  assign list_slot[TMO_LIST] = tmo_job_slot_i;

  for (genvar l = 0; l < NUM_LISTS; l++) begin : g_list
    always_comb begin
      list_valid_d[l] = list_valid_q[l];
      list_head_d[l]  = list_head_q[l];
      list_tail_d[l]  = list_append[l] ? list_slot[l] : list_tail_q[l];
      if (list_pop[l]) begin
        if (list_head_q[l] == list_tail_q[l]) begin
          list_valid_d[l] = list_append[l];
          list_head_d[l]  = list_slot[l];
        end else begin
          list_head_d[l] = msg_next_i[list_head_q[l]];
        end
      end else if (!list_valid_q[l] && list_append[l]) begin
        list_valid_d[l] = 1'b1;
        list_head_d[l]  = list_slot[l];
      end
    end

    assign next_we_o[l]  = list_append[l] && list_valid_q[l];
    assign next_idx_o[l] = list_tail_q[l];
    assign next_val_o[l] = list_slot[l];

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

  // Header copy
  logic hdr_re;
  logic [IBUF_PTR_W-1:0] hdr_raddr;
  hdr_t hdr;

  csw_ram_1r1w #(
      .DEPTH(IBUF_DEPTH),
      .WIDTH(HDR_W)
  ) u_hdr_ram (
      .clk_i  (clk_i),
      .we_i   (hdr_we_i),
      .waddr_i(hdr_waddr_i),
      .wdata_i(hdr_wdata_i),
      .re_i   (hdr_re),
      .raddr_i(hdr_raddr),
      .rdata_o(hdr)
  );

  // Job in progress, its header on the RAM output
  logic job_valid_d, job_valid_q;
  logic [IBUF_PTR_W-1:0] job_slot_d, job_slot_q;
  err_e job_type_d, job_type_cur_q;
  logic [LEN_W-1:0] job_len_d, job_len_q;
  logic job_logged_d, job_logged_q;
  logic job_sent_d, job_sent_q;
  logic job_log_d, job_log_cur_q;

  logic walk_valid_d, walk_valid_q;
  logic [IBUF_PTR_W-1:0] walk_slot_d, walk_slot_q;
  logic [LEN_W-1:0] walk_left_d, walk_left_q;

  gen_msg_t turn_d, turn_q;
  err_evt_t err_d, err_q;
  err_evt_t held_d, held_q;

  logic prefer_tmo_d, prefer_tmo_q;

  cls_e job_cls;
  logic need_log, need_resp, log_fire, resp_fire, turn_free, job_done, issue;
  logic issue_tmo;

  assign job_cls = opcode_class(hdr.opcode);
  assign need_log = job_log_cur_q;
  assign need_resp = (job_type_cur_q == ERR_UNROUTABLE || job_type_cur_q == ERR_HEAD_TIMEOUT) &&
      (job_cls == CLS_REQ || job_cls == CLS_SNP);
  assign turn_free = !turn_q.valid || turn_ready_i;

  // A job's event goes to a holding register first, so the job never waits
  // on the rx path in its own cycle.
  assign log_fire = job_valid_q && need_log && !job_logged_q && !held_q.valid;
  assign resp_fire = job_valid_q && need_resp && !job_sent_q && turn_free;
  assign job_done = job_valid_q && !walk_valid_q &&
      (!need_log || job_logged_q || log_fire) && (!need_resp || job_sent_q || resp_fire);

  assign issue = (!job_valid_q || job_done) && (list_valid_q[RX_LIST] || list_valid_q[TMO_LIST]);
  assign issue_tmo = list_valid_q[TMO_LIST] && (prefer_tmo_q || !list_valid_q[RX_LIST]);
  assign list_pop[RX_LIST] = issue && !issue_tmo;
  assign list_pop[TMO_LIST] = issue && issue_tmo;

  assign hdr_re = issue;
  assign hdr_raddr = issue_tmo ? list_head_q[TMO_LIST] : list_head_q[RX_LIST];

  // Error response
  gen_msg_t response;
  always_comb begin
    response = '0;
    response.valid = 1'b1;
    response.hdr.src_id = NODE_SWITCH;
    response.hdr.dst_id = hdr.src_id;
    response.hdr.txn_id = hdr.txn_id;
    response.hdr.addr = hdr.addr;
    response.hdr.orig_id = hdr.orig_id;
    response.hdr.status = (job_type_cur_q == ERR_HEAD_TIMEOUT) ? ST_TIMEOUT : ST_UNROUTABLE;
    if (job_cls == CLS_SNP) begin
      response.cls = CLS_RSP;
      response.hdr.opcode = OP_RSP_ERR;
      response.hdr.agent_mask = '1;
    end else if (hdr.opcode == OP_CLEAN_EVICT) begin
      response.cls = CLS_RSP;
      response.hdr.opcode = OP_CMP_ERR;
    end else begin
      response.cls = CLS_DAT;
      response.hdr.opcode = OP_DATA_ERR;
      response.hdr.len = LEN_W'(LINE_FLITS);
    end
  end

  always_comb begin
    job_valid_d = job_valid_q;
    job_slot_d = job_slot_q;
    job_type_d = job_type_cur_q;
    job_log_d = job_log_cur_q;
    job_len_d = job_len_q;
    job_logged_d = job_logged_q || log_fire;
    job_sent_d = job_sent_q || resp_fire;
    walk_valid_d = walk_valid_q;
    walk_slot_d = walk_slot_q;
    walk_left_d = walk_left_q;
    prefer_tmo_d = prefer_tmo_q;
    free_valid_o = 1'b0;
    free_slot_o = job_slot_q;

    // Payload flits, one per cycle
    if (walk_valid_q) begin
      free_valid_o = 1'b1;
      free_slot_o  = walk_slot_q;
      walk_slot_d  = flit_next_i[walk_slot_q];
      walk_left_d  = walk_left_q - 1'b1;
      walk_valid_d = walk_left_q != LEN_W'(1);
    end

    // Header flit, then its payload
    if (job_done) begin
      job_valid_d  = 1'b0;
      free_valid_o = 1'b1;
      free_slot_o  = job_slot_q;
      if (job_len_q != '0) begin
        walk_valid_d = 1'b1;
        walk_slot_d  = flit_next_i[job_slot_q];
        walk_left_d  = job_len_q;
      end
    end

    if (issue) begin
      job_valid_d = 1'b1;
      job_slot_d = hdr_raddr;
      job_type_d = job_type_q[hdr_raddr];
      job_log_d = job_log_q[hdr_raddr];
      job_len_d = msg_len_i[hdr_raddr];
      job_logged_d = 1'b0;
      job_sent_d = 1'b0;
      prefer_tmo_d = !issue_tmo;
    end
  end

  // Turnaround output
  always_comb begin
    turn_d = turn_q;
    if (turn_q.valid && turn_ready_i) begin
      turn_d.valid = 1'b0;
    end
    if (resp_fire) begin
      turn_d = response;
    end
  end

  // Event output, an rx event first
  always_comb begin
    held_d = held_q;
    err_d  = '0;
    if (rx_err_i.valid) begin
      err_d = rx_err_i;
    end else if (held_q.valid) begin
      err_d = held_q;
      held_d.valid = 1'b0;
    end
    if (log_fire) begin
      held_d.valid = 1'b1;
      held_d.etype = job_type_cur_q;
      held_d.port  = PORT_W'(PORT_ID);
      held_d.hdr   = hdr;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_slot_q <= '0;
      job_type_cur_q <= ERR_UNROUTABLE;
      job_log_cur_q <= 1'b0;
      job_len_q <= '0;
      job_logged_q <= 1'b0;
      job_sent_q <= 1'b0;
      walk_valid_q <= 1'b0;
      walk_slot_q <= '0;
      walk_left_q <= '0;
      prefer_tmo_q <= 1'b0;
      turn_q <= '0;
      err_q <= '0;
      held_q <= '0;
    end else begin
      job_valid_q <= job_valid_d;
      job_slot_q <= job_slot_d;
      job_type_cur_q <= job_type_d;
      job_log_cur_q <= job_log_d;
      job_len_q <= job_len_d;
      job_logged_q <= job_logged_d;
      job_sent_q <= job_sent_d;
      walk_valid_q <= walk_valid_d;
      walk_slot_q <= walk_slot_d;
      walk_left_q <= walk_left_d;
      prefer_tmo_q <= prefer_tmo_d;
      turn_q <= turn_d;
      err_q <= err_d;
      held_q <= held_d;
    end
  end

  assign turn_msg_o = turn_q;
  assign err_o = err_q;
  assign busy_o = list_valid_q[RX_LIST] || list_valid_q[TMO_LIST] || job_valid_q || walk_valid_q;

  `CSW_ASSERT(HeldNotOverwritten, log_fire |-> !held_q.valid)

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, FLIT_W == 256 || FLIT_W == 512)
  `CSW_ASSERT(TurnHeld, turn_q.valid && !turn_ready_i |=> turn_q.valid && $stable(turn_q))
  `CSW_ASSERT(TurnKnown, !$isunknown({turn_q.valid, turn_ready_i}))
  `CSW_ASSERT(JobsApart, rx_job_valid_i && tmo_job_valid_i |-> rx_job_slot_i != tmo_job_slot_i)
  `CSW_ASSERT(WalkLength, walk_valid_q |-> walk_left_q != '0)

endmodule
