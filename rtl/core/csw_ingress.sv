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
    parameter bit FILTER = 1'b0
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      link_up_i,
    input  logic                      rx_valid_i,
    input  logic         [FLIT_W-1:0] rx_data_i,
    input  side_t                     rx_side_i,
    output logic                      rx_crd_valid_o,
    output crd_t                      rx_crd_o,
    input  route_entry_t              route_table_i [ROUTE_ENTRIES],
    input  logic                      route_we_i,
    input  logic         [NODE_W-1:0] route_index_i,
    input  route_entry_t              route_entry_i,
    input  logic         [       5:0] egr_credit_i  [    NUM_PORTS][NUM_CLASSES],
    input  csr_ctrl_t                 csr_i,
    input  logic                      tick_i,
    output alloc_req_t                alloc_req_o   [  NUM_CLASSES][  NUM_PORTS],
    input  alloc_gnt_t                alloc_gnt_i,
    input  depart_t                   depart_i      [    NUM_PORTS],
    output fab_meta_t                 fab_meta_o,
    output logic         [FLIT_W-1:0] fab_data_o,
    output gen_msg_t                  turn_msg_o,
    input  logic                      turn_ready_i,
    output err_evt_t                  err_o,
    output logic                      rx_flit_o,
    output coh_op_t                   coh_op_o,
    input  logic                      coh_op_ready_i,
    input  coh_rel_t                  coh_rel_i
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

  // Route-table entry of the flit on rx, read a cycle ahead so that the
  // table mux stays out of the cycle that queues the message. A table write
  // of the same cycle is forwarded, because routing in the next cycle must
  // already see it.
  hdr_t ahead_hdr;
  logic [NODE_W-1:0] ahead_dst_id;
  route_entry_t ahead_entry, route_entry_q;

  assign ahead_hdr = hdr_t'(rx_data_i[HDR_W-1:0]);
  assign ahead_dst_id = ahead_hdr.dst_id;
  assign ahead_entry = (route_we_i && route_index_i == ahead_dst_id) ?
      route_entry_i : route_table_i[ahead_dst_id];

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
  logic [1:0] wait_pending;
  logic [ORDER_ENTRIES-1:0] entry_pinned;
  logic [PATH_W-1:0] entry_path[ORDER_ENTRIES];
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

  // Buffer slots. The slot of the next stored flit is picked a cycle ahead
  // from the registered free mask, so that the many per-slot writes start at
  // a flop. A slot freed in this cycle can be picked from the next one.

  logic [IBUF_DEPTH-1:0] free_d, free_q;
  logic [IBUF_DEPTH-1:0] open_d, open_q;
  logic [IBUF_DEPTH-1:0] pick_gnt, spare_gnt, alloc_vec;
  logic [IBUF_PTR_W-1:0] pick_slot, spare_slot;
  logic pick_any, spare_any;
  logic [IBUF_PTR_W-1:0] alloc_slot_q, alloc_slot;
  logic alloc_any_q, alloc_any;
  logic store;

  always_comb begin
    alloc_vec = '0;
    alloc_vec[alloc_slot_q] = 1'b1;
  end

  csw_prio_arb #(
      .N(IBUF_DEPTH)
  ) u_alloc_pick (
      .req_i(free_q),
      .gnt_o(pick_gnt),
      .idx_o(pick_slot),
      .any_o(pick_any)
  );

  csw_prio_arb #(
      .N(IBUF_DEPTH)
  ) u_alloc_spare (
      .req_i(free_q & ~alloc_vec),
      .gnt_o(spare_gnt),
      .idx_o(spare_slot),
      .any_o(spare_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
      alloc_any_q  <= 1'b1;
    end else begin
      alloc_slot_q <= store ? spare_slot : pick_slot;
      alloc_any_q  <= store ? spare_any : pick_any;
    end
  end

  assign alloc_slot = alloc_slot_q;
  assign alloc_any  = alloc_any_q;

  logic [IBUF_PTR_W-1:0] flit_next_q[IBUF_DEPTH];
  logic [IBUF_PTR_W-1:0] msg_next_q[IBUF_DEPTH];
  logic [LEN_W-1:0] msg_len_q[IBUF_DEPTH];
  logic msg_ordered_q[IBUF_DEPTH];
  logic [VC_W-1:0] msg_vc_q[IBUF_DEPTH];
  logic [ORDER_IDX_W-1:0] msg_entry_q[IBUF_DEPTH];
  logic [DOMAIN_W-1:0] msg_domain_q[IBUF_DEPTH];
  logic [NODE_W-1:0] msg_dst_id_q[IBUF_DEPTH];
  logic [VOQ_W-1:0] msg_voq_q[IBUF_DEPTH];
  logic msg_lookup_q[IBUF_DEPTH];
  logic [VC_IDX_W-1:0] slot_vc_q[IBUF_DEPTH];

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
      .wait_pending_o (wait_pending),
      .idle_o         (rx_idle)
  );

  // Buffer write

  logic [FLIT_W-1:0] store_data;
  hdr_t store_hdr;

  always_comb begin
    store_hdr = hdr;
    if (store_poison) begin
      store_hdr.opcode = OP_DATA_ERR;
      store_hdr.status = ST_POISON;
    end
    store_data = rx_data_q;
    if (store_head) begin
      store_data[HDR_W-1:0] = store_hdr;
    end
    if (store_zero) begin
      store_data = '0;
    end
  end

  logic ram_re;
  logic [IBUF_PTR_W-1:0] ram_raddr;

  csw_ram_1r1w #(
      .DEPTH(IBUF_DEPTH),
      .WIDTH(FLIT_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (store),
      .waddr_i(alloc_slot),
      .wdata_i(store_data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(fab_data_o)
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
      .wait_pending_i    (wait_pending),
      .wait_app_i        (wait_app),
      .wait_data_i       (rx_data_cls),
      .wait_slot_i       (app_slot),
      .wait_domain_i     (app_domain),
      .wait_dst_id_i     (app_dst_id),
      .wait_len_i        (app_len),
      .wait_vc_i         (app_vc),
      .msg_next_i        (msg_next_q),
      .msg_domain_i      (msg_domain_q),
      .msg_dst_id_i      (msg_dst_id_q),
      .msg_len_i         (msg_len_q),
      .msg_vc_i          (msg_vc_q),
      .msg_lookup_i      (msg_lookup_q),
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
      .route_table_i     (route_table_i),
      .egr_credit_i      (egr_credit_i),
      .held_clear_i      (coh_link_valid && msg_ordered_q[coh_link_slot]),
      .held_clear_idx_i  (msg_entry_q[coh_link_slot]),
      .discard_valid_i   (tmo_valid && tmo_ordered),
      .discard_idx_i     (tmo_entry),
      .gnt_valid_i       (alloc_gnt_i.valid && gnt_ordered),
      .gnt_idx_i         (gnt_entry),
      .gnt_path_i        (alloc_gnt_i.path),
      .depart_i          (depart_i),
      .entry_pinned_o    (entry_pinned),
      .entry_path_o      (entry_path),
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
      voq_app_voq[WAIT_PORT] = msg_voq_q[coh_link_slot];
      voq_app_slot[WAIT_PORT] = coh_link_slot;
      voq_app_len[WAIT_PORT] = msg_len_q[coh_link_slot];
      voq_app_ordered[WAIT_PORT] = msg_ordered_q[coh_link_slot];
      voq_app_vc[WAIT_PORT] = msg_vc_q[coh_link_slot];
      voq_app_entry[WAIT_PORT] = msg_entry_q[coh_link_slot];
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

  // The limits are registered at each port, so that the register block's
  // fan-out to every port is a path of its own.
  logic [ 7:0] age_limit_q;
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

  csw_ingress_voq #(
      .NUM_PORTS(NUM_PORTS)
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
      .msg_next_i    (msg_next_q),
      .msg_len_i     (msg_len_q),
      .msg_ordered_i (msg_ordered_q),
      .msg_vc_i      (msg_vc_q),
      .msg_entry_i   (msg_entry_q),
      .next_we_o     (voq_next_we),
      .next_idx_o    (voq_next_idx),
      .next_val_o    (voq_next_val),
      .entry_pinned_i(entry_pinned),
      .entry_path_i  (entry_path),
      .alloc_req_o   (alloc_req_o),
      .alloc_gnt_i   (alloc_gnt_i),
      .gnt_slot_o    (gnt_slot),
      .gnt_len_o     (gnt_len),
      .gnt_ordered_o (gnt_ordered),
      .gnt_entry_o   (gnt_entry),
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
      .msg_next_i     (msg_next_q),
      .flit_next_i    (flit_next_q),
      .msg_len_i      (msg_len_q),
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

  // Fabric read, one flit per cycle from the grant on

  logic rd_valid_q, rd_head_q;
  logic [IBUF_PTR_W-1:0] rd_slot_q;
  logic [LEN_W-1:0] rd_left_q;
  logic [PORT_W-1:0] rd_port_q;
  cls_e rd_cls_q;
  logic [VC_W-1:0] rd_vc_q;
  logic rd_more;

  assign rd_more = rd_valid_q && rd_left_q != '0;
  assign ram_re = alloc_gnt_i.valid || rd_more;
  assign ram_raddr = alloc_gnt_i.valid ? gnt_slot : flit_next_q[rd_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_head_q <= 1'b0;
      rd_slot_q <= '0;
      rd_left_q <= '0;
      rd_port_q <= '0;
      rd_cls_q <= CLS_REQ;
      rd_vc_q <= '0;
    end else if (alloc_gnt_i.valid) begin
      rd_valid_q <= 1'b1;
      rd_head_q <= 1'b1;
      rd_slot_q <= gnt_slot;
      rd_left_q <= gnt_len;
      rd_port_q <= alloc_gnt_i.port;
      rd_cls_q <= alloc_gnt_i.cls;
      rd_vc_q <= alloc_gnt_i.vc;
    end else if (rd_more) begin
      rd_head_q <= 1'b0;
      rd_slot_q <= flit_next_q[rd_slot_q];
      rd_left_q <= rd_left_q - 1'b1;
    end else begin
      rd_valid_q <= 1'b0;
    end
  end

  always_comb begin
    fab_meta_o = '0;
    fab_meta_o.valid = rd_valid_q;
    fab_meta_o.src_port = PORT_W'(PORT_ID);
    fab_meta_o.dst_port = rd_port_q;
    fab_meta_o.cls = rd_cls_q;
    fab_meta_o.vc = rd_vc_q;
    fab_meta_o.head = rd_head_q;
    fab_meta_o.last = rd_left_q == '0;
  end

  // Slice operations, in builds with a filter

  logic coh_free_valid, coh_drop_valid;
  logic [IBUF_PTR_W-1:0] coh_free_slot, coh_drop_slot;
  logic coh_busy;

  if (FILTER) begin : g_coh
    csw_ingress_coh #(
        .PORT_ID(PORT_ID)
    ) u_coh (
        .clk_i            (clk_i),
        .rst_ni           (rst_ni),
        .hdr_we_i         (store && store_head),
        .hdr_waddr_i      (alloc_slot),
        .hdr_wdata_i      (hdr),
        .rx_app_i         (coh_app),
        .rx_slot_i        (app_slot),
        .rx_kind_i        (coh_kind),
        .wait_app_i       (rel_lookup),
        .wait_slot_i      (rel_slot),
        .flit_next_i      (flit_next_q),
        .msg_len_i        (msg_len_q),
        .free_valid_o     (coh_free_valid),
        .free_slot_o      (coh_free_slot),
        .drop_free_valid_o(coh_drop_valid),
        .drop_free_slot_o (coh_drop_slot),
        .coh_op_o         (coh_op_o),
        .coh_op_ready_i   (coh_op_ready_i),
        .coh_rel_i        (coh_rel_i),
        .link_valid_o     (coh_link_valid),
        .link_slot_o      (coh_link_slot),
        .busy_o           (coh_busy)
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

    logic unused_coh;
    assign unused_coh = ^{coh_op_ready_i, coh_rel_i, coh_app, coh_kind, rel_lookup};
  end

  // Slot bookkeeping

  logic [IBUF_DEPTH-1:0] rd_free_vec, err_free_vec, coh_free_vec, store_vec, discard_vec, vc_slots;

  always_comb begin
    rd_free_vec = '0;
    err_free_vec = '0;
    coh_free_vec = '0;
    store_vec = '0;
    rd_free_vec[rd_slot_q] = rd_valid_q;
    err_free_vec[err_free_slot] = err_free_valid;
    for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
      coh_free_vec[s] = (coh_free_valid && coh_free_slot == IBUF_PTR_W'(s)) ||
          (coh_drop_valid && coh_drop_slot == IBUF_PTR_W'(s));
    end
    store_vec[alloc_slot] = store;
    for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
      vc_slots[s] = slot_vc_q[s] == rx_vc;
    end
    discard_vec = link_up_i ? '0 : open_q;

    free_d = (free_q & ~store_vec) | rd_free_vec | err_free_vec | coh_free_vec | discard_vec;

    open_d = open_q;
    if (!link_up_i) begin
      open_d = '0;
    end else begin
      if (clear_open) begin
        open_d = open_d & ~vc_slots;
      end
      if (store_open) begin
        open_d = open_d | store_vec;
      end
    end
  end

  // Freed flits per VC for the credit return
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      free_inc[v] = '0;
      if (rd_valid_q && slot_vc_q[rd_slot_q] == VC_IDX_W'(v)) begin
        free_inc[v] = free_inc[v] + 1'b1;
      end
      if (coh_free_valid && slot_vc_q[coh_free_slot] == VC_IDX_W'(v)) begin
        free_inc[v] = free_inc[v] + 1'b1;
      end
      if (coh_drop_valid && slot_vc_q[coh_drop_slot] == VC_IDX_W'(v)) begin
        free_inc[v] = free_inc[v] + 1'b1;
      end
      if (err_free_valid && slot_vc_q[err_free_slot] == VC_IDX_W'(v)) begin
        free_inc[v] = free_inc[v] + 1'b1;
      end
      if (drop_credit && rx_vc == VC_IDX_W'(v)) begin
        free_inc[v] = free_inc[v] + 1'b1;
      end
      if (!link_up_i) begin
        free_inc[v] = free_inc[v] + INC_W'(open_flits[v]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      open_q <= '0;
    end else begin
      free_q <= free_d;
      open_q <= open_d;
    end
  end

  // Per-slot lists and message facts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        flit_next_q[s] <= '0;
        msg_next_q[s] <= '0;
        msg_len_q[s] <= '0;
        msg_ordered_q[s] <= 1'b0;
        msg_vc_q[s] <= '0;
        msg_entry_q[s] <= '0;
        msg_domain_q[s] <= '0;
        msg_dst_id_q[s] <= '0;
        msg_voq_q[s] <= '0;
        msg_lookup_q[s] <= 1'b0;
        slot_vc_q[s] <= '0;
      end
    end else begin
      if (store) begin
        slot_vc_q[alloc_slot] <= rx_vc;
      end
      if (store_head) begin
        msg_len_q[alloc_slot] <= hdr.len;
        msg_ordered_q[alloc_slot] <= hdr_ordered;
        msg_vc_q[alloc_slot] <= hdr_vc;
        msg_entry_q[alloc_slot] <= rx_entry;
        msg_domain_q[alloc_slot] <= hdr.domain;
        msg_dst_id_q[alloc_slot] <= hdr.dst_id;
        msg_lookup_q[alloc_slot] <= cop_valid && cop_kind == COP_LOOKUP;
      end
      if (rel_route) begin
        msg_entry_q[rel_slot] <= rel_entry;
        msg_voq_q[rel_slot]   <= rel_voq;
      end
      if (hold_app) begin
        msg_voq_q[app_slot] <= app_voq;
      end
      if (job_partial) begin
        // Only the flits already stored are chained behind the header.
        msg_len_q[job_slot] <= partial_len;
      end
      if (store && link_flit) begin
        flit_next_q[last_slot] <= alloc_slot;
      end
      for (int unsigned l = 0; l < 2; l++) begin
        if (voq_next_we[l]) begin
          msg_next_q[voq_next_idx[l]] <= voq_next_val[l];
        end
        if (err_next_we[l]) begin
          msg_next_q[err_next_idx[l]] <= err_next_val[l];
        end
      end
      if (wait_next_we) begin
        msg_next_q[wait_next_idx] <= wait_next_val;
      end
    end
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
  assign unused_inputs = ^{csr_i.class_weight, csr_i.trk_timeout};

  logic unused_alloc_gnt;
  assign unused_alloc_gnt = ^{pick_gnt, spare_gnt, order_busy, ahead_hdr};

  // Checks

  `CSW_ASSERT_INIT(
      ParamCheck,
      NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && (FLIT_W == 256 || FLIT_W == 512) && PORT_ID < NUM_PORTS)

  `CSW_ASSERT(StoreHasSlot, store |-> alloc_any && free_q[alloc_slot])
  `CSW_ASSERT(ReadFreeNotFree, rd_valid_q |-> !free_q[rd_slot_q])
  `CSW_ASSERT(CohFreeNotFree, coh_free_valid |-> !free_q[coh_free_slot])
  `CSW_ASSERT(DropFreeNotFree, coh_drop_valid |-> !free_q[coh_drop_slot])
  `CSW_ASSERT(ErrFreeNotFree, err_free_valid |-> !free_q[err_free_slot])
  `CSW_ASSERT(DiscardNotFree, (discard_vec & free_q) == '0)
  `CSW_ASSERT(
      FreesApart,
      (rd_free_vec & err_free_vec) == '0 && (rd_free_vec & discard_vec) == '0 && (err_free_vec & discard_vec) == '0 && (coh_free_vec & (rd_free_vec | err_free_vec | discard_vec)) == '0)
  `CSW_ASSERT(GrantAfterTail, alloc_gnt_i.valid |-> !rd_more)
  // Every writer of the message-next pointers targets its own slot
  logic [4:0] next_we_all;
  logic [IBUF_PTR_W-1:0] next_idx_all[5];
  logic next_writes_apart;

  assign next_we_all = {wait_next_we, err_next_we, voq_next_we};
  assign next_idx_all = '{
          voq_next_idx[0],
          voq_next_idx[1],
          err_next_idx[0],
          err_next_idx[1],
          wait_next_idx
      };

  always_comb begin
    next_writes_apart = 1'b1;
    for (int unsigned i = 0; i < 5; i++) begin
      for (int unsigned j = i + 1; j < 5; j++) begin
        if (next_we_all[i] && next_we_all[j] && next_idx_all[i] == next_idx_all[j]) begin
          next_writes_apart = 1'b0;
        end
      end
    end
  end

  `CSW_ASSERT(NextWritesApart, next_writes_apart)
  `CSW_ASSERT(RxKnown, !$isunknown({rx_valid_i, link_up_i}))

`ifndef SYNTHESIS
  // Slot count kept apart from the free mask, so a double free shows up
  int unsigned used_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_count_q <= 0;
    end else begin
      used_count_q <= used_count_q + 32'(store) - $countones(rd_free_vec) -
          $countones(err_free_vec) - $countones(coh_free_vec) - $countones(discard_vec);
    end
  end

  `CSW_ASSERT(FreePlusUsed, $countones(free_q) + used_count_q == IBUF_DEPTH)
  `CSW_ASSERT(
      NoLeak,
      rx_idle && !voq_busy && !err_busy && !rd_valid_q && wait_valid == '0 && !coh_busy |-> free_q == '1)
`endif

endmodule
