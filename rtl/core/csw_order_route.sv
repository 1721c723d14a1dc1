// Routing of ordered messages in one ingress
//
// This holds the ordering tracker and the two wait queues. The rx header is
// looked up in the tracker in its decode cycle and either follows a live
// entry's pin, opens an entry or waits. Each cycle at most one wait-queue
// head is released, routed with the table of that cycle, and handed back to
// be linked into its VOQ, sent as a Lookup, or answered as unroutable.
`include "csw_assert.svh"

module csw_order_route
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned PORT_ID = 0,
    parameter bit FILTER = 1'b0,
    localparam int unsigned NUM_VOQS = NUM_CLASSES * NUM_PORTS,
    localparam int unsigned VOQ_W = $clog2(NUM_VOQS)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // rx header in its decode cycle
    input  logic                             hdr_ordered_i,
    input  logic                             hdr_data_i,
    input  logic         [     DOMAIN_W-1:0] hdr_domain_i,
    input  logic         [       NODE_W-1:0] hdr_dst_id_i,
    input  logic         [       PORT_W-1:0] route_port_i,
    input  logic                             route_unroutable_i,
    output logic                             ord_hit_o,
    output logic                             ord_wait_o,
    output logic         [       PORT_W-1:0] rx_port_o,
    output logic                             rx_unroutable_o,
    output logic         [  ORDER_IDX_W-1:0] rx_entry_o,
    // rx message stored, counted and held
    input  logic                             rx_open_i,
    input  logic                             rx_count_i,
    input  logic                             rx_held_i,
    input  logic         [  ORDER_IDX_W-1:0] rx_count_idx_i,
    // entries held by messages being received
    input  logic         [ORDER_ENTRIES-1:0] hold_i,
    // whole message appended to a wait queue
    input  logic                             wait_app_i,
    input  logic                             wait_data_i,
    input  logic         [   IBUF_PTR_W-1:0] wait_slot_i,
    input  logic         [     DOMAIN_W-1:0] wait_domain_i,
    input  logic         [       NODE_W-1:0] wait_dst_id_i,
    input  logic         [        LEN_W-1:0] wait_len_i,
    input  logic         [         VC_W-1:0] wait_vc_i,
    // message lists and facts of the buffer
    input  logic         [   IBUF_PTR_W-1:0] msg_next_i        [   IBUF_DEPTH],
    input  logic         [     DOMAIN_W-1:0] msg_domain_i      [   IBUF_DEPTH],
    input  logic         [       NODE_W-1:0] msg_dst_id_i      [   IBUF_DEPTH],
    input  logic         [        LEN_W-1:0] msg_len_i         [   IBUF_DEPTH],
    input  logic         [         VC_W-1:0] msg_vc_i          [   IBUF_DEPTH],
    input  logic                             msg_lookup_i      [   IBUF_DEPTH],
    output logic                             next_we_o,
    output logic         [   IBUF_PTR_W-1:0] next_idx_o,
    output logic         [   IBUF_PTR_W-1:0] next_val_o,
    // release of a wait-queue head
    input  logic                             job_busy_i,
    input  logic                             link_busy_i,
    output logic                             rel_route_o,
    output logic                             rel_link_o,
    output logic                             rel_lookup_o,
    output logic                             rel_job_o,
    output logic         [   IBUF_PTR_W-1:0] rel_slot_o,
    output logic         [        VOQ_W-1:0] rel_voq_o,
    output logic         [        LEN_W-1:0] rel_len_o,
    output logic         [         VC_W-1:0] rel_vc_o,
    output logic         [  ORDER_IDX_W-1:0] rel_entry_o,
    output logic         [              1:0] wait_valid_o,
    // route table and egress credit figures
    input  route_entry_t                     route_table_i     [ROUTE_ENTRIES],
    input  logic         [              5:0] egr_credit_i      [    NUM_PORTS][NUM_CLASSES],
    // tracker updates from the slices, the VOQs, the allocator and the egresses
    input  logic                             held_clear_i,
    input  logic         [  ORDER_IDX_W-1:0] held_clear_idx_i,
    input  logic                             discard_valid_i,
    input  logic         [  ORDER_IDX_W-1:0] discard_idx_i,
    input  logic                             gnt_valid_i,
    input  logic         [  ORDER_IDX_W-1:0] gnt_idx_i,
    input  logic         [       PATH_W-1:0] gnt_path_i,
    input  depart_t                          depart_i          [    NUM_PORTS],
    output logic         [ORDER_ENTRIES-1:0] entry_pinned_o,
    output logic         [       PATH_W-1:0] entry_path_o      [ORDER_ENTRIES],
    output logic         [ORDER_ENTRIES-1:0] entry_pin_next_o,
    output logic         [       PATH_W-1:0] entry_path_next_o [ORDER_ENTRIES],
    output logic                             busy_o
);

  // Ordering tracker, looked up by the rx header and by both wait-queue heads

  localparam int unsigned RX_LOOKUP = 0;
  localparam int unsigned NUM_LOOKUPS = 3;
  localparam int unsigned WAIT_PORT = 0;
  localparam int unsigned RX_PORT = 1;

  logic [NUM_LOOKUPS-1:0] lookup_data;
  logic [DOMAIN_W-1:0] lookup_domain[NUM_LOOKUPS];
  logic [NODE_W-1:0] lookup_dst[NUM_LOOKUPS];
  logic [NUM_LOOKUPS-1:0] order_hit;
  logic [ORDER_IDX_W-1:0] order_hit_idx[NUM_LOOKUPS];
  logic [PORT_W-1:0] order_hit_port[NUM_LOOKUPS];
  logic [1:0] order_free;
  logic [ORDER_IDX_W-1:0] order_free_idx[2];
  logic [1:0] open_valid;
  logic [ORDER_IDX_W-1:0] open_idx[2];
  logic [DOMAIN_W-1:0] open_domain[2];
  logic [NODE_W-1:0] open_dst[2];
  logic [PORT_W-1:0] open_port[2];
  logic [1:0] inc_valid;
  logic [ORDER_IDX_W-1:0] inc_idx[2];
  logic [1:0] held_set;
  logic [ORDER_IDX_W-1:0] held_set_idx[2];
  logic [ORDER_ENTRIES-1:0] entry_held;
  logic [1:0] wait_valid;

  csw_order #(
      .NUM_PORTS  (NUM_PORTS),
      .PORT_ID    (PORT_ID),
      .NUM_LOOKUPS(NUM_LOOKUPS),
      .FILTER     (FILTER)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_data_i   (lookup_data),
      .lookup_domain_i (lookup_domain),
      .lookup_dst_i    (lookup_dst),
      .hit_o           (order_hit),
      .hit_idx_o       (order_hit_idx),
      .hit_port_o      (order_hit_port),
      .free_any_o      (order_free),
      .free_idx_o      (order_free_idx),
      .open_valid_i    (open_valid),
      .open_idx_i      (open_idx),
      .open_domain_i   (open_domain),
      .open_dst_i      (open_dst),
      .open_port_i     (open_port),
      .hold_i          (hold_i),
      .inc_valid_i     (inc_valid),
      .inc_idx_i       (inc_idx),
      .held_set_i      (held_set),
      .held_set_idx_i  (held_set_idx),
      .held_clear_i    (held_clear_i),
      .held_clear_idx_i(held_clear_idx_i),
      .held_o          (entry_held),
      .discard_valid_i (discard_valid_i),
      .discard_idx_i   (discard_idx_i),
      .gnt_valid_i     (gnt_valid_i),
      .gnt_idx_i       (gnt_idx_i),
      .gnt_path_i      (gnt_path_i),
      .depart_i        (depart_i),
      .pinned_o        (entry_pinned_o),
      .path_o          (entry_path_o),
      .pinned_next_o   (entry_pin_next_o),
      .path_next_o     (entry_path_next_o),
      .busy_o          (busy_o)
  );

  // Rx header: an ordered message waits while its class queue is busy or no
  // entry can take its domain, and otherwise follows a live entry's pin.
  logic [1:0] wait_busy;
  logic ord_hit;

  assign lookup_data[RX_LOOKUP] = hdr_data_i;
  assign lookup_domain[RX_LOOKUP] = hdr_domain_i;
  assign lookup_dst[RX_LOOKUP] = hdr_dst_id_i;

  assign ord_hit = hdr_ordered_i && order_hit[RX_LOOKUP];
  // A live domain whose caching read is held for its slice also waits.
  assign ord_wait_o = hdr_ordered_i &&
      (wait_busy[hdr_data_i] || (!order_hit[RX_LOOKUP] && !order_free[hdr_data_i]) ||
       (order_hit[RX_LOOKUP] && entry_held[order_hit_idx[RX_LOOKUP]]));
  assign ord_hit_o = ord_hit;
  assign rx_port_o = ord_hit ? order_hit_port[RX_LOOKUP] : route_port_i;
  assign rx_unroutable_o = route_unroutable_i && !ord_hit && !ord_wait_o;
  assign rx_entry_o = order_hit[RX_LOOKUP] ? order_hit_idx[RX_LOOKUP] : order_free_idx[hdr_data_i];


  // A wait queue is busy while it holds a whole message. One still being
  // received for it joins at its tail, and a later message of its domain
  // comes on the same VC, so it cannot arrive before that tail.
  always_comb begin
    for (int unsigned c = 0; c < 2; c++) begin
      wait_busy[c] = wait_valid[c];
    end
  end

  // Wait queues

  logic [1:0] wait_pop;
  logic [IBUF_PTR_W-1:0] wait_slot[2];
  logic [DOMAIN_W-1:0] wait_domain[2];
  logic [NODE_W-1:0] wait_dst_id[2];
  logic [LEN_W-1:0] wait_len[2];
  logic [VC_W-1:0] wait_vc[2];

  csw_order_queue u_wait (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .app_valid_i  (wait_app_i),
      .app_data_i   (wait_data_i),
      .app_slot_i   (wait_slot_i),
      .app_domain_i (wait_domain_i),
      .app_dst_id_i (wait_dst_id_i),
      .app_len_i    (wait_len_i),
      .app_vc_i     (wait_vc_i),
      .msg_next_i   (msg_next_i),
      .msg_domain_i (msg_domain_i),
      .msg_dst_id_i (msg_dst_id_i),
      .msg_len_i    (msg_len_i),
      .msg_vc_i     (msg_vc_i),
      .next_we_o    (next_we_o),
      .next_idx_o   (next_idx_o),
      .next_val_o   (next_val_o),
      .pop_i        (wait_pop),
      .valid_o      (wait_valid),
      .head_slot_o  (wait_slot),
      .head_domain_o(wait_domain),
      .head_dst_id_o(wait_dst_id),
      .head_len_o   (wait_len),
      .head_vc_o    (wait_vc)
  );

  // Release of a wait-queue head, one per cycle. A head is routed when its
  // domain is live or an entry of its class is free. A head that turns out
  // unroutable goes to the error queue, in a cycle without an rx job.
  logic [1:0] wait_can, wait_hit, wait_unroutable;
  logic [PORT_W-1:0] wait_port[2];
  logic wait_prio_q;
  logic rel_valid, rel_cls, rel_route, rel_job, rel_open, rel_lookup;
  logic [PORT_W-1:0] rel_port;
  logic [ORDER_IDX_W-1:0] rel_entry;

  for (genvar c = 0; c < 2; c++) begin : g_release
    localparam cls_e CLS = c ? CLS_DAT : CLS_REQ;
    logic [PORT_W-1:0] first_port;
    logic no_candidate;

    assign lookup_data[1+c] = 1'(c);
    assign lookup_domain[1+c] = wait_domain[c];
    assign lookup_dst[1+c] = wait_dst_id[c];

    csw_route_compute #(
        .NUM_PORTS(NUM_PORTS)
    ) u_wait_route (
        .entry_i     (route_table_i[wait_dst_id[c]]),
        .cls_i       (CLS),
        .ordered_i   (1'b1),
        .egr_credit_i(egr_credit_i),
        .port_o      (first_port),
        .unroutable_o(no_candidate)
    );

    assign wait_hit[c] = order_hit[1+c];
    assign wait_unroutable[c] = !order_hit[1+c] && no_candidate;
    assign wait_port[c] = order_hit[1+c] ? order_hit_port[1+c] : first_port;
    assign wait_can[c] = wait_valid[c] && !link_busy_i &&
        ((order_hit[1+c] && !entry_held[order_hit_idx[1+c]]) || (!order_hit[1+c] && order_free[c])) &&
        !(wait_unroutable[c] && job_busy_i);
  end

  assign rel_valid = wait_can != '0;
  assign rel_cls = (&wait_can) ? wait_prio_q : wait_can[1];
  assign rel_job = rel_valid && wait_unroutable[rel_cls];
  assign rel_route = rel_valid && !wait_unroutable[rel_cls];
  assign rel_open = rel_route && !wait_hit[rel_cls];
  // A caching read leaving the wait queue sends its Lookup and is held
  assign rel_lookup = rel_route && !rel_cls && msg_lookup_i[wait_slot[0]];
  assign rel_port = wait_port[rel_cls];
  assign rel_entry = wait_hit[rel_cls] ? order_hit_idx[1+rel_cls] : order_free_idx[rel_cls];
  assign wait_pop = rel_valid ? (rel_cls ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_prio_q <= 1'b0;
    end else if (&wait_can) begin
      wait_prio_q <= !rel_cls;
    end
  end

  // Tracker updates
  assign open_valid[RX_PORT] = rx_open_i;
  assign open_idx[RX_PORT] = order_free_idx[hdr_data_i];
  assign open_domain[RX_PORT] = hdr_domain_i;
  assign open_dst[RX_PORT] = hdr_dst_id_i;
  assign open_port[RX_PORT] = route_port_i;
  assign open_valid[WAIT_PORT] = rel_open;
  assign open_idx[WAIT_PORT] = order_free_idx[rel_cls];
  assign open_domain[WAIT_PORT] = wait_domain[rel_cls];
  assign open_dst[WAIT_PORT] = wait_dst_id[rel_cls];
  assign open_port[WAIT_PORT] = rel_port;

  assign inc_valid[RX_PORT] = rx_count_i;
  assign inc_idx[RX_PORT] = rx_count_idx_i;
  assign inc_valid[WAIT_PORT] = rel_route;
  assign inc_idx[WAIT_PORT] = rel_entry;

  assign held_set[RX_PORT] = rx_held_i;
  assign held_set_idx[RX_PORT] = rx_count_idx_i;
  assign held_set[WAIT_PORT] = rel_lookup;
  assign held_set_idx[WAIT_PORT] = rel_entry;

  // Released head
  assign rel_route_o = rel_route;
  assign rel_link_o = rel_route && !rel_lookup;
  assign rel_lookup_o = rel_lookup;
  assign rel_job_o = rel_job;
  assign rel_slot_o = wait_slot[rel_cls];
  assign rel_voq_o = VOQ_W'(32'(rel_cls ? CLS_DAT : CLS_REQ) * NUM_PORTS + 32'(rel_port));
  assign rel_len_o = wait_len[rel_cls];
  assign rel_vc_o = wait_vc[rel_cls];
  assign rel_entry_o = rel_entry;
  assign wait_valid_o = wait_valid;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && PORT_ID < NUM_PORTS)
  `CSW_ASSERT(ReleaseJobAlone, rel_job |-> !job_busy_i)
  `CSW_ASSERT(ReleaseNotWithLink, rel_valid |-> !link_busy_i)

endmodule
