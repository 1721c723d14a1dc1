// Ingress of one port
//
// A flit is registered from rx, checked against its credit pool and, if it
// starts a message, decoded and routed in the next cycle. Flits are written to
// the shared 64-flit buffer and chained into their message. A message joins
// the virtual output queue of its (class, egress port) when its tail arrives,
// so only whole messages are offered to the allocator. A grant streams the
// message from the buffer one flit per cycle onto the fabric. Ordered
// messages take the egress of their domain from the ordering tracker, or wait
// unrouted in a per-class queue while the tracker has no entry for them.
`include "csw_assert.svh"

module csw_ingress
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 512,
    parameter int unsigned PORT_ID = 0,
    parameter bit FILTER = 1'b0,
    // The grant comes from a register, decided on the previous cycle's offer
    // (both fabrics), rather than in the cycle of the offer
    parameter bit GNT_REG = 1'b1,
    // The offer carries pins and paths for the multistage fabric
    parameter bit OFFER_PINS = 1'b1
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Reset of the credit register, asserted and released at clock edges
    input  logic                          rst_pin_ni,
    input  logic                          link_up_i,
    input  logic                          rx_valid_i,
    input  logic         [    FLIT_W-1:0] rx_data_i,
    input  side_t                         rx_side_i,
    output logic                          rx_crd_valid_o,
    output crd_t                          rx_crd_o,
    input  logic                          route_we_i,
    input  logic         [    NODE_W-1:0] route_index_i,
    input  route_entry_t                  route_entry_i,
    input  logic         [           5:0] egr_credit_i   [  NUM_PORTS][NUM_CLASSES],
    input  csr_ctrl_t                     csr_i,
    input  logic                          tick_i,
    output alloc_req_t                    alloc_req_o    [NUM_CLASSES][  NUM_PORTS],
    input  alloc_gnt_t                    alloc_gnt_i,
    input  logic                          alloc_gnt_voq_i[NUM_CLASSES][  NUM_PORTS],
    input  depart_t                       depart_i       [  NUM_PORTS],
    output fab_meta_t                     fab_meta_o,
    output logic         [    FLIT_W-1:0] fab_data_o,
    output gen_msg_t                      turn_msg_o,
    input  logic                          turn_ready_i,
    output err_evt_t                      err_o,
    output logic                          rx_flit_o,
    output coh_op_t                       coh_op_o,
    input  logic                          coh_op_ready_i,
    output coh_op_t                       coh_lkp_o      [ NUM_SLICES],
    input  logic         [NUM_SLICES-1:0] coh_lkp_ready_i,
    input  coh_rel_t                      coh_rel_i
);

  localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int unsigned VC_IDX_W = $clog2(NUM_VCS);
  localparam int unsigned NUM_VOQS = NUM_CLASSES * NUM_PORTS;
  localparam int unsigned VOQ_W = $clog2(NUM_VOQS);
  localparam int unsigned INC_W = 4;


  // Rx register

  logic rx_valid_q;
  logic [FLIT_W-1:0] rx_data_q;
  side_t rx_side_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_valid_q <= 1'b0;
      rx_side_q  <= '0;
    end else begin
      rx_valid_q <= rx_valid_i;
      rx_side_q  <= rx_side_i;
    end
  end

  always_ff @(posedge clk_i) begin
    rx_data_q <= rx_data_i;
  end

  // Route-table copy, written by the register block's broadcast in the same
  // cycle as every other copy
  route_entry_t route_table[ROUTE_ENTRIES];

  csw_route_table #(
      .NUM_PORTS(NUM_PORTS)
  ) u_route_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (route_we_i),
      .index_i      (route_index_i),
      .entry_i      (route_entry_i),
      .route_table_o(route_table)
  );

  // Route-table entry of the flit on rx, read a cycle ahead so that the
  // table mux stays out of the cycle that queues the message. A write to the
  // copy in the same cycle is forwarded, so that routing in the next cycle
  // sees the table as the wait queues see it then.
  hdr_t ahead_hdr;
  logic [NODE_W-1:0] ahead_dst_id;
  route_entry_t ahead_entry, route_entry_q;

  assign ahead_hdr = hdr_t'(rx_data_i[HDR_W-1:0]);
  assign ahead_dst_id = ahead_hdr.dst_id;
  assign ahead_entry = (route_we_i && route_index_i == ahead_dst_id) ?
      route_entry_i : route_table[ahead_dst_id];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_entry_q <= '0;
    end else begin
      route_entry_q <= ahead_entry;
    end
  end

  // Decode and route

  hdr_t hdr;
  logic vc_ok;
  logic [VC_IDX_W-1:0] rx_vc;
  logic last;

  assign hdr   = hdr_t'(rx_data_q[HDR_W-1:0]);
  assign vc_ok = 32'(rx_side_q.vc) < VCS_PER_CLASS;
  assign rx_vc = VC_IDX_W'(32'(rx_side_q.cls) * VCS_PER_CLASS + 32'(rx_side_q.vc));
  assign last  = rx_side_q.last;

  logic malformed;
  logic hdr_ordered;
  logic [VC_W-1:0] hdr_vc;
  logic poisoned;
  logic cop_valid, cop_consume, cop_hold;
  cop_e cop_kind;

  csw_ingress_decode #(
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FILTER       (FILTER)
  ) u_decode (
      .hdr_i        (hdr),
      .side_i       (rx_side_q),
      .malformed_o  (malformed),
      .ordered_o    (hdr_ordered),
      .vc_o         (hdr_vc),
      .poisoned_o   (poisoned),
      .cop_valid_o  (cop_valid),
      .cop_kind_o   (cop_kind),
      .cop_consume_o(cop_consume),
      .cop_hold_o   (cop_hold)
  );

  logic [PORT_W-1:0] route_port;
  logic unroutable;

  csw_route_compute #(
      .NUM_PORTS(NUM_PORTS)
  ) u_route (
      .entry_i     (route_entry_q),
      .cls_i       (rx_side_q.cls),
      .ordered_i   (hdr_ordered),
      .egr_credit_i(egr_credit_i),
      .port_o      (route_port),
      .unroutable_o(unroutable)
  );

  // Routing of ordered messages

  localparam int unsigned WAIT_PORT = 0;
  localparam int unsigned RX_PORT = 1;

  logic rx_data_cls;
  logic ord_wait, ord_hit, rx_unroutable;
  logic [PORT_W-1:0] rx_port;
  logic [ORDER_IDX_W-1:0] rx_entry;
  logic [ORDER_ENTRIES-1:0] order_hold;
  logic [ORDER_ENTRIES-1:0] entry_pinned;
  logic [PATH_W-1:0] entry_path[ORDER_ENTRIES];
  logic [ORDER_ENTRIES-1:0] entry_pin_next;
  logic [PATH_W-1:0] entry_path_next[ORDER_ENTRIES];
  logic order_busy;
  logic coh_link_valid;
  logic [IBUF_PTR_W-1:0] coh_link_slot;
  logic gnt_ordered;
  logic [ORDER_IDX_W-1:0] gnt_entry;
  logic tmo_valid;
  logic tmo_ordered;
  logic [ORDER_IDX_W-1:0] tmo_entry;
  logic [1:0] wait_valid;
  logic wait_next_we;
  logic [IBUF_PTR_W-1:0] wait_next_idx, wait_next_val;
  logic rel_route, rel_link, rel_lookup, rel_job;
  logic [IBUF_PTR_W-1:0] rel_slot;
  logic [VOQ_W-1:0] rel_voq;
  logic [LEN_W-1:0] rel_len;
  logic [VC_W-1:0] rel_vc;
  logic [ORDER_IDX_W-1:0] rel_entry;

  assign rx_data_cls = rx_side_q.cls == CLS_DAT;

  // Credit check and return

  logic crd_ok;
  logic [NUM_VCS-1:0][INC_W-1:0] free_inc;

  csw_ingress_credit #(
      .VCS_PER_CLASS(VCS_PER_CLASS)
  ) u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rst_pin_ni    (rst_pin_ni),
      .link_up_i     (link_up_i),
      .flit_valid_i  (rx_valid_q && vc_ok),
      .flit_vc_i     (rx_vc),
      .flit_cls_i    (rx_side_q.cls),
      .flit_pool_i   (rx_side_q.pool),
      .credit_ok_o   (crd_ok),
      .free_inc_i    (free_inc),
      .rx_crd_valid_o(rx_crd_valid_o),
      .rx_crd_o      (rx_crd_o)
  );

  logic [IBUF_PTR_W-1:0] alloc_slot;
  logic store;

  logic [IBUF_PTR_W-1:0] flit_next[IBUF_DEPTH];
  logic [IBUF_PTR_W-1:0] msg_next[IBUF_DEPTH];
  logic [LEN_W-1:0] msg_len[IBUF_DEPTH];
  logic msg_ordered[IBUF_DEPTH];
  logic [VC_W-1:0] msg_vc[IBUF_DEPTH];
  logic [ORDER_IDX_W-1:0] msg_entry[IBUF_DEPTH];
  logic [DOMAIN_W-1:0] msg_domain[IBUF_DEPTH];
  logic [NODE_W-1:0] msg_dst_id[IBUF_DEPTH];
  logic [VOQ_W-1:0] msg_voq[IBUF_DEPTH];
  logic msg_lookup[IBUF_DEPTH];

  // Receive side

  logic store_head, store_open, store_zero, store_poison;
  logic drop_credit, clear_open, link_flit;
  logic app_valid;
  logic [VOQ_W-1:0] app_voq;
  logic [IBUF_PTR_W-1:0] app_slot;
  logic [LEN_W-1:0] app_len;
  logic app_ordered;
  logic [VC_W-1:0] app_vc;
  logic [ORDER_IDX_W-1:0] app_entry;
  logic wait_app;
  logic hold_app;
  logic coh_app;
  cop_e coh_kind;
  logic [DOMAIN_W-1:0] app_domain;
  logic [NODE_W-1:0] app_dst_id;
  logic rx_open_entry;
  logic job_valid, job_partial;
  logic [IBUF_PTR_W-1:0] job_slot;
  err_e job_type;
  err_evt_t rx_err;
  logic [LEN_W-1:0] partial_len;
  logic [IBUF_PTR_W-1:0] last_slot;
  logic [NUM_VCS-1:0][LEN_W-1:0] open_flits;
  logic rx_idle;

  csw_ingress_rx #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .PORT_ID      (PORT_ID)
  ) u_rx (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .link_up_i      (link_up_i),
      .rx_valid_i     (rx_valid_q),
      .rx_cls_i       (rx_side_q.cls),
      .vc_ok_i        (vc_ok),
      .rx_vc_i        (rx_vc),
      .last_i         (last),
      .crd_ok_i       (crd_ok),
      .hdr_i          (hdr),
      .malformed_i    (malformed),
      .poisoned_i     (poisoned),
      .hdr_ordered_i  (hdr_ordered),
      .hdr_vc_i       (hdr_vc),
      .cop_valid_i    (cop_valid),
      .cop_kind_i     (cop_kind),
      .cop_consume_i  (cop_consume),
      .cop_hold_i     (cop_hold),
      .rx_unroutable_i(rx_unroutable),
      .ord_wait_i     (ord_wait),
      .ord_hit_i      (ord_hit),
      .rx_port_i      (rx_port),
      .rx_entry_i     (rx_entry),
      .alloc_slot_i   (alloc_slot),
      .store_o        (store),
      .store_head_o   (store_head),
      .store_open_o   (store_open),
      .store_zero_o   (store_zero),
      .store_poison_o (store_poison),
      .drop_credit_o  (drop_credit),
      .clear_open_o   (clear_open),
      .link_flit_o    (link_flit),
      .app_valid_o    (app_valid),
      .app_voq_o      (app_voq),
      .app_slot_o     (app_slot),
      .app_len_o      (app_len),
      .app_ordered_o  (app_ordered),
      .app_vc_o       (app_vc),
      .app_entry_o    (app_entry),
      .app_domain_o   (app_domain),
      .app_dst_id_o   (app_dst_id),
      .wait_app_o     (wait_app),
      .hold_app_o     (hold_app),
      .coh_app_o      (coh_app),
      .coh_kind_o     (coh_kind),
      .rx_open_entry_o(rx_open_entry),
      .job_valid_o    (job_valid),
      .job_partial_o  (job_partial),
      .job_slot_o     (job_slot),
      .job_type_o     (job_type),
      .rx_err_o       (rx_err),
      .partial_len_o  (partial_len),
      .last_slot_o    (last_slot),
      .open_flits_o   (open_flits),
      .order_hold_o   (order_hold),
      .idle_o         (rx_idle)
  );

  csw_order_route #(
      .NUM_PORTS(NUM_PORTS),
      .PORT_ID  (PORT_ID),
      .FILTER   (FILTER)
  ) u_order_route (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .hdr_ordered_i     (hdr_ordered),
      .hdr_data_i        (rx_data_cls),
      .hdr_domain_i      (hdr.domain),
      .hdr_dst_id_i      (hdr.dst_id),
      .route_port_i      (route_port),
      .route_unroutable_i(unroutable),
      .ord_hit_o         (ord_hit),
      .ord_wait_o        (ord_wait),
      .rx_port_o         (rx_port),
      .rx_unroutable_o   (rx_unroutable),
      .rx_entry_o        (rx_entry),
      .rx_open_i         (store_head && rx_open_entry),
      .rx_count_i        ((app_valid || hold_app) && app_ordered),
      .rx_held_i         (hold_app && app_ordered),
      .rx_count_idx_i    (app_entry),
      .hold_i            (order_hold),
      .wait_app_i        (wait_app),
      .wait_data_i       (rx_data_cls),
      .wait_slot_i       (app_slot),
      .wait_domain_i     (app_domain),
      .wait_dst_id_i     (app_dst_id),
      .wait_len_i        (app_len),
      .wait_vc_i         (app_vc),
      .msg_next_i        (msg_next),
      .msg_domain_i      (msg_domain),
      .msg_dst_id_i      (msg_dst_id),
      .msg_len_i         (msg_len),
      .msg_vc_i          (msg_vc),
      .msg_lookup_i      (msg_lookup),
      .next_we_o         (wait_next_we),
      .next_idx_o        (wait_next_idx),
      .next_val_o        (wait_next_val),
      .job_busy_i        (job_valid),
      .link_busy_i       (coh_link_valid),
      .rel_route_o       (rel_route),
      .rel_link_o        (rel_link),
      .rel_lookup_o      (rel_lookup),
      .rel_job_o         (rel_job),
      .rel_slot_o        (rel_slot),
      .rel_voq_o         (rel_voq),
      .rel_len_o         (rel_len),
      .rel_vc_o          (rel_vc),
      .rel_entry_o       (rel_entry),
      .wait_valid_o      (wait_valid),
      .route_table_i     (route_table),
      .egr_credit_i      (egr_credit_i),
      .held_clear_i      (coh_link_valid && msg_ordered[coh_link_slot]),
      .held_clear_idx_i  (msg_entry[coh_link_slot]),
      .discard_valid_i   (tmo_valid && tmo_ordered),
      .discard_idx_i     (tmo_entry),
      .gnt_valid_i       (alloc_gnt_i.valid && gnt_ordered),
      .gnt_idx_i         (gnt_entry),
      .gnt_path_i        (alloc_gnt_i.path),
      .depart_i          (depart_i),
      .entry_pinned_o    (entry_pinned),
      .entry_path_o      (entry_path),
      .entry_pin_next_o  (entry_pin_next),
      .entry_path_next_o (entry_path_next),
      .busy_o            (order_busy)
  );

  // Queues and error jobs

  logic [1:0] voq_app_valid;
  logic [VOQ_W-1:0] voq_app_voq[2];
  logic [IBUF_PTR_W-1:0] voq_app_slot[2];
  logic [LEN_W-1:0] voq_app_len[2];
  logic [1:0] voq_app_ordered;
  logic [VC_W-1:0] voq_app_vc[2];
  logic [ORDER_IDX_W-1:0] voq_app_entry[2];

  // A release from a slice takes the first append port ahead of the wait
  // queues, which then hold their heads for a cycle.

  always_comb begin
    if (coh_link_valid) begin
      voq_app_valid[WAIT_PORT] = 1'b1;
      voq_app_voq[WAIT_PORT] = msg_voq[coh_link_slot];
      voq_app_slot[WAIT_PORT] = coh_link_slot;
      voq_app_len[WAIT_PORT] = msg_len[coh_link_slot];
      voq_app_ordered[WAIT_PORT] = msg_ordered[coh_link_slot];
      voq_app_vc[WAIT_PORT] = msg_vc[coh_link_slot];
      voq_app_entry[WAIT_PORT] = msg_entry[coh_link_slot];
    end else begin
      voq_app_valid[WAIT_PORT] = rel_link;
      voq_app_voq[WAIT_PORT] = rel_voq;
      voq_app_slot[WAIT_PORT] = rel_slot;
      voq_app_len[WAIT_PORT] = rel_len;
      voq_app_ordered[WAIT_PORT] = 1'b1;
      voq_app_vc[WAIT_PORT] = rel_vc;
      voq_app_entry[WAIT_PORT] = rel_entry;
    end

    voq_app_valid[RX_PORT] = app_valid;
    voq_app_voq[RX_PORT] = app_voq;
    voq_app_slot[RX_PORT] = app_slot;
    voq_app_len[RX_PORT] = app_len;
    voq_app_ordered[RX_PORT] = app_ordered;
    voq_app_vc[RX_PORT] = app_vc;
    voq_app_entry[RX_PORT] = app_entry;
  end

  logic [1:0] voq_next_we;
  logic [IBUF_PTR_W-1:0] voq_next_idx[2];
  logic [IBUF_PTR_W-1:0] voq_next_val[2];
  logic [IBUF_PTR_W-1:0] gnt_slot;
  logic [LEN_W-1:0] gnt_len;
  logic [IBUF_PTR_W-1:0] tmo_slot;
  logic voq_busy, err_busy;
  logic pf_valid, gnt_pf;
  logic [IBUF_PTR_W-1:0] pf_slot;
  logic [LEN_W-1:0] pf_len;

  // The limits are registered at each port, so that the register block's
  // fan-out to every port is a path of its own.
  logic [7:0] age_limit_q;
  logic [15:0] head_timeout_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_limit_q    <= CSR_CTRL_RESET.age_limit;
      head_timeout_q <= CSR_CTRL_RESET.head_timeout;
    end else begin
      age_limit_q    <= csr_i.age_limit;
      head_timeout_q <= csr_i.head_timeout;
    end
  end

  // Granted queue, one-hot by queue index
  logic [NUM_CLASSES*NUM_PORTS-1:0] gnt_voq;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_gnt_cls
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_gnt_port
      assign gnt_voq[c*NUM_PORTS+p] = alloc_gnt_voq_i[c][p];
    end
  end

  csw_ingress_voq #(
      .NUM_PORTS (NUM_PORTS),
      .GNT_REG   (GNT_REG),
      .OFFER_PINS(OFFER_PINS)
  ) u_voq (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .age_limit_i   (age_limit_q),
      .head_timeout_i(head_timeout_q),
      .tick_i        (tick_i),
      .app_valid_i   (voq_app_valid),
      .app_voq_i     (voq_app_voq),
      .app_slot_i    (voq_app_slot),
      .app_len_i     (voq_app_len),
      .app_ordered_i (voq_app_ordered),
      .app_vc_i      (voq_app_vc),
      .app_entry_i   (voq_app_entry),
      .msg_next_i    (msg_next),
      .msg_len_i     (msg_len),
      .msg_ordered_i (msg_ordered),
      .msg_vc_i      (msg_vc),
      .msg_entry_i   (msg_entry),
      .next_we_o     (voq_next_we),
      .next_idx_o    (voq_next_idx),
      .next_val_o    (voq_next_val),
      .entry_pinned_i(entry_pinned),
      .entry_path_i  (entry_path),
      .pin_next_i    (entry_pin_next),
      .path_next_i   (entry_path_next),
      .alloc_req_o   (alloc_req_o),
      .alloc_gnt_i   (alloc_gnt_i),
      .gnt_voq_i     (gnt_voq),
      .gnt_slot_o    (gnt_slot),
      .gnt_len_o     (gnt_len),
      .gnt_ordered_o (gnt_ordered),
      .gnt_entry_o   (gnt_entry),
      .pf_valid_o    (pf_valid),
      .pf_slot_o     (pf_slot),
      .pf_len_o      (pf_len),
      .gnt_pf_o      (gnt_pf),
      .tmo_valid_o   (tmo_valid),
      .tmo_slot_o    (tmo_slot),
      .tmo_ordered_o (tmo_ordered),
      .tmo_entry_o   (tmo_entry),
      .busy_o        (voq_busy)
  );

  logic [1:0] err_next_we;
  logic [IBUF_PTR_W-1:0] err_next_idx[2];
  logic [IBUF_PTR_W-1:0] err_next_val[2];
  logic err_free_valid;
  logic [IBUF_PTR_W-1:0] err_free_slot;

  csw_ingress_err #(
      .FLIT_W (FLIT_W),
      .PORT_ID(PORT_ID)
  ) u_err (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .hdr_we_i       (store && store_head),
      .hdr_waddr_i    (alloc_slot),
      .hdr_wdata_i    (hdr),
      .rx_job_valid_i (job_valid || rel_job),
      .rx_job_slot_i  (job_valid ? job_slot : rel_slot),
      .rx_job_type_i  (job_valid ? job_type : ERR_UNROUTABLE),
      .rx_job_log_i   (!job_valid),
      .tmo_job_valid_i(tmo_valid),
      .tmo_job_slot_i (tmo_slot),
      .msg_next_i     (msg_next),
      .flit_next_i    (flit_next),
      .msg_len_i      (msg_len),
      .next_we_o      (err_next_we),
      .next_idx_o     (err_next_idx),
      .next_val_o     (err_next_val),
      .free_valid_o   (err_free_valid),
      .free_slot_o    (err_free_slot),
      .rx_err_i       (rx_err),
      .err_o          (err_o),
      .turn_msg_o     (turn_msg_o),
      .turn_ready_i   (turn_ready_i),
      .busy_o         (err_busy)
  );

  // Buffer, flit chains and fabric read

  logic coh_free_valid, coh_drop_valid;
  logic [IBUF_PTR_W-1:0] coh_free_slot, coh_drop_slot;
  logic coh_busy;

  csw_ingress_buf #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W       (FLIT_W),
      .PORT_ID      (PORT_ID),
      .GNT_REG      (GNT_REG)
  ) u_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .link_up_i       (link_up_i),
      .rx_data_i       (rx_data_q),
      .rx_vc_i         (rx_vc),
      .store_i         (store),
      .store_head_i    (store_head),
      .store_open_i    (store_open),
      .store_zero_i    (store_zero),
      .store_poison_i  (store_poison),
      .clear_open_i    (clear_open),
      .link_flit_i     (link_flit),
      .last_slot_i     (last_slot),
      .drop_credit_i   (drop_credit),
      .open_flits_i    (open_flits),
      .alloc_slot_o    (alloc_slot),
      .err_free_valid_i(err_free_valid),
      .err_free_slot_i (err_free_slot),
      .coh_free_valid_i(coh_free_valid),
      .coh_free_slot_i (coh_free_slot),
      .coh_drop_valid_i(coh_drop_valid),
      .coh_drop_slot_i (coh_drop_slot),
      .free_inc_o      (free_inc),
      .flit_next_o     (flit_next),
      .alloc_gnt_i     (alloc_gnt_i),
      .gnt_slot_i      (gnt_slot),
      .gnt_len_i       (gnt_len),
      .pf_valid_i      (pf_valid),
      .pf_slot_i       (pf_slot),
      .pf_len_i        (pf_len),
      .gnt_pf_i        (gnt_pf),
      .fab_meta_o      (fab_meta_o),
      .fab_data_o      (fab_data_o),
      .hdr_ordered_i   (hdr_ordered),
      .hdr_vc_i        (hdr_vc),
      .hdr_entry_i     (rx_entry),
      .hdr_lookup_i    (cop_valid && cop_kind == COP_LOOKUP),
      .rel_route_i     (rel_route),
      .rel_slot_i      (rel_slot),
      .rel_entry_i     (rel_entry),
      .rel_voq_i       (rel_voq),
      .hold_app_i      (hold_app),
      .app_slot_i      (app_slot),
      .app_voq_i       (app_voq),
      .job_partial_i   (job_partial),
      .job_slot_i      (job_slot),
      .partial_len_i   (partial_len),
      .voq_next_we_i   (voq_next_we),
      .voq_next_idx_i  (voq_next_idx),
      .voq_next_val_i  (voq_next_val),
      .err_next_we_i   (err_next_we),
      .err_next_idx_i  (err_next_idx),
      .err_next_val_i  (err_next_val),
      .wait_next_we_i  (wait_next_we),
      .wait_next_idx_i (wait_next_idx),
      .wait_next_val_i (wait_next_val),
      .msg_next_o      (msg_next),
      .msg_len_o       (msg_len),
      .msg_ordered_o   (msg_ordered),
      .msg_vc_o        (msg_vc),
      .msg_entry_o     (msg_entry),
      .msg_domain_o    (msg_domain),
      .msg_dst_id_o    (msg_dst_id),
      .msg_voq_o       (msg_voq),
      .msg_lookup_o    (msg_lookup),
      .idle_i          (rx_idle && !voq_busy && !err_busy && wait_valid == '0 && !coh_busy)
  );

  // Slice operations, in builds with a filter

  if (FILTER) begin : g_coh
    // Every operation joins its list a cycle after the cycle that decides
    // it, from these registers, so that neither the rx decisions nor the
    // release of a wait-queue head reach the list pointers. The hold,
    // tracker count, held bit and header copy are still written in the
    // deciding cycle. Both appends are delayed alike, so their order is kept.
    logic rx_op_valid_q;
    logic [IBUF_PTR_W-1:0] rx_op_slot_q;
    cop_e rx_op_kind_q;
    logic [SLICE_W-1:0] rx_op_slice_q;
    logic wait_op_valid_q;
    logic [IBUF_PTR_W-1:0] wait_op_slot_q;
    logic coh_unit_busy;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_op_valid_q   <= 1'b0;
        rx_op_slot_q    <= '0;
        rx_op_kind_q    <= COP_LOOKUP;
        rx_op_slice_q   <= '0;
        wait_op_valid_q <= 1'b0;
        wait_op_slot_q  <= '0;
      end else begin
        rx_op_valid_q   <= coh_app;
        rx_op_slot_q    <= app_slot;
        rx_op_kind_q    <= coh_kind;
        rx_op_slice_q   <= hdr.addr[SLICE_W-1:0];
        wait_op_valid_q <= rel_lookup;
        wait_op_slot_q  <= rel_slot;
      end
    end

    assign coh_busy = coh_unit_busy || rx_op_valid_q || wait_op_valid_q;

    csw_ingress_coh #(
        .PORT_ID(PORT_ID)
    ) u_coh (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .hdr_we_i         (store && store_head),
        .hdr_waddr_i      (alloc_slot),
        .hdr_wdata_i      (hdr),
        .rx_app_i         (rx_op_valid_q),
        .rx_slot_i        (rx_op_slot_q),
        .rx_kind_i        (rx_op_kind_q),
        .rx_slice_i       (rx_op_slice_q),
        .wait_app_i       (wait_op_valid_q),
        .wait_slot_i      (wait_op_slot_q),
        .flit_next_i      (flit_next),
        .msg_len_i        (msg_len),
        .free_valid_o     (coh_free_valid),
        .free_slot_o      (coh_free_slot),
        .drop_free_valid_o(coh_drop_valid),
        .drop_free_slot_o (coh_drop_slot),
        .coh_op_o         (coh_op_o),
        .coh_op_ready_i   (coh_op_ready_i),
        .coh_lkp_o        (coh_lkp_o),
        .coh_lkp_ready_i  (coh_lkp_ready_i),
        .coh_rel_i        (coh_rel_i),
        .link_valid_o     (coh_link_valid),
        .link_slot_o      (coh_link_slot),
        .busy_o           (coh_unit_busy)
    );
  end else begin : g_no_coh
    assign coh_free_valid = 1'b0;
    assign coh_free_slot = '0;
    assign coh_drop_valid = 1'b0;
    assign coh_drop_slot = '0;
    assign coh_link_valid = 1'b0;
    assign coh_link_slot = '0;
    assign coh_busy = 1'b0;
    assign coh_op_o = '0;
    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_no_lkp
      assign coh_lkp_o[s] = '0;
    end

    logic unused_coh;
    assign unused_coh = ^{coh_op_ready_i, coh_lkp_ready_i, coh_rel_i, coh_app, coh_kind, rel_lookup};
  end

  // Counters and unused inputs

  logic rx_flit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rx_flit_q <= 1'b0;
    end else begin
      rx_flit_q <= crd_ok;
    end
  end

  assign rx_flit_o = rx_flit_q;

  logic unused_inputs;
  assign unused_inputs = ^{csr_i.class_weight, csr_i.trk_timeout, csr_i.crd_timeout};

  logic unused_signals;
  assign unused_signals = ^{order_busy, ahead_hdr};

  // Checks

  `CSW_ASSERT_INIT(
      ParamCheck,
      NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && (FLIT_W == 256 || FLIT_W == 512) && PORT_ID < NUM_PORTS)


  `CSW_ASSERT(RxKnown, !$isunknown({rx_valid_i, link_up_i}))

endmodule
