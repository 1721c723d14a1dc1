// Switch top level: ports, fabric, registers and error containment
//
// One ingress and one egress per port meet through the allocator and the flat
// crossbar, or through the multistage fabric. The reset is synchronized here
// and every unit below runs on the synchronized reset, while the registers
// that drive the outputs clear at clock edges from a level of their own. A
// link is up one cycle after both ends show ready.
`include "csw_assert.svh"

module csw_top
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W        = 512,
    parameter int unsigned FABRIC        = 0,
    parameter int unsigned SF_ENTRIES    = 131072,
    parameter int unsigned NUM_AGENTS    = 16
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    // Links
    output logic               link_ready_o  [NUM_PORTS],
    input  logic               link_ready_i  [NUM_PORTS],
    input  logic               rx_valid_i    [NUM_PORTS],
    input  logic  [FLIT_W-1:0] rx_data_i     [NUM_PORTS],
    input  side_t              rx_side_i     [NUM_PORTS],
    output logic               rx_crd_valid_o[NUM_PORTS],
    output crd_t               rx_crd_o      [NUM_PORTS],
    output logic               tx_valid_o    [NUM_PORTS],
    output logic  [FLIT_W-1:0] tx_data_o     [NUM_PORTS],
    output side_t              tx_side_o     [NUM_PORTS],
    input  logic               tx_crd_valid_i[NUM_PORTS],
    input  crd_t               tx_crd_i      [NUM_PORTS],
    // APB4
    input  logic  [      15:0] paddr_i,
    input  logic               psel_i,
    input  logic               penable_i,
    input  logic               pwrite_i,
    input  logic  [      31:0] pwdata_i,
    input  logic  [       3:0] pstrb_i,
    input  logic  [       2:0] pprot_i,
    output logic  [      31:0] prdata_o,
    output logic               pready_o,
    output logic               pslverr_o,
    // Interrupt
    output logic               irq_o
);

  localparam int unsigned NUM_ERR_SRC = 2 * NUM_PORTS + NUM_SLICES;
  localparam int unsigned TICK_W = $clog2(TICK_CYCLES);
  localparam bit FILTER = SF_ENTRIES != 0;

  // Build checks
  if (FABRIC > 1) begin : g_fabric_check
    $fatal(1, "csw_top: FABRIC = %0d is neither 0 (flat) nor 1 (multistage)", FABRIC);
  end
  if (FABRIC == 1 && NUM_PORTS != 16 && NUM_PORTS != 32) begin : g_multistage_check
    $fatal(1, "csw_top: FABRIC = 1 needs NUM_PORTS of 16 or 32, not %0d", NUM_PORTS);
  end
  if (NUM_PORTS < 8 || NUM_PORTS > MAX_PORTS) begin : g_ports_check
    $fatal(1, "csw_top: NUM_PORTS = %0d is outside 8 to 32", NUM_PORTS);
  end
  if (VCS_PER_CLASS < 1 || VCS_PER_CLASS > MAX_VCS_PER_CLASS) begin : g_vcs_check
    $fatal(1, "csw_top: VCS_PER_CLASS = %0d is outside 1 to 4", VCS_PER_CLASS);
  end
  if (FLIT_W != 256 && FLIT_W != 512) begin : g_flit_check
    $fatal(1, "csw_top: FLIT_W = %0d is neither 256 nor 512", FLIT_W);
  end
  if (SF_ENTRIES != 0 && (SF_ENTRIES < 16384 || SF_ENTRIES > 524288)) begin : g_sf_check
    $fatal(1, "csw_top: SF_ENTRIES = %0d is neither 0 nor 16K to 512K", SF_ENTRIES);
  end
  if (NUM_AGENTS < 4 || NUM_AGENTS > MAX_AGENTS) begin : g_agents_check
    $fatal(1, "csw_top: NUM_AGENTS = %0d is outside 4 to 32", NUM_AGENTS);
  end

  // Reset
  logic rst_n;
  logic rst_pin_n;

  csw_rst_sync u_rst_sync (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .rst_no    (rst_n),
      .rst_pin_no(rst_pin_n)
  );

  // Link start
  logic [NUM_PORTS-1:0] link_ready_q;
  logic [NUM_PORTS-1:0] partner_ready;
  logic [NUM_PORTS-1:0] link_up_d;
  logic [NUM_PORTS-1:0] link_up_q;
  // Copy for the egresses, since link_up_q already has a wide fan-out inside
  // each ingress. It is marked dont_touch so that synthesis keeps it apart.
  (* dont_touch = "true" *)logic [NUM_PORTS-1:0] link_up_egress_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_link_ready
    assign link_ready_o[p]  = link_ready_q[p];
    assign partner_ready[p] = link_ready_i[p];
  end

  // The partner's level is sampled once. Both link-up copies take the same
  // value, and nothing else reads link_ready_i.
  assign link_up_d = link_ready_q & partner_ready;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q        <= '0;
      link_up_egress_q <= '0;
    end else begin
      link_up_q        <= link_up_d;
      link_up_egress_q <= link_up_d;
    end
  end

  // Pin register, cleared synchronously so that link_ready_o changes only at
  // clock edges, also when rst_ni falls between them
  always_ff @(posedge clk_i) begin
    if (!rst_pin_n) begin
      link_ready_q <= '0;
    end else begin
      link_ready_q <= {NUM_PORTS{rst_n}};
    end
  end

  // Timer tick, one register copy per ingress and one for a multistage
  // fabric, so that no single register drives every port. The copies are
  // marked dont_touch because synthesis would merge equal registers.
  localparam int unsigned TICK_COPIES = NUM_PORTS + (FABRIC == 1 ? 1 : 0);

  logic [TICK_W-1:0] tick_count_q;
  logic tick_end;
  (* dont_touch = "true" *) logic [TICK_COPIES-1:0] tick_q;
  (* dont_touch = "true" *) logic [NUM_PORTS-1:0] egress_tick_q;

  assign tick_end = tick_count_q == TICK_W'(TICK_CYCLES - 1);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q  <= '0;
      tick_q        <= '0;
      egress_tick_q <= '0;
    end else begin
      tick_count_q  <= tick_end ? '0 : tick_count_q + 1'b1;
      tick_q        <= {TICK_COPIES{tick_end}};
      egress_tick_q <= {NUM_PORTS{tick_end}};
    end
  end

  // Discard slots of ports stalled for credit. One slot every
  // STALL_SLOT_CYCLES cycles goes to the stalled ports in turn, and only
  // while every port has room for the error response it may cause. The
  // egress flags and responses are registered per port before the turn and
  // the OR, so that each egress output drives only a wire. With that cycle
  // the response of a slot shows in the room flags within seven cycles
  // (STALL_RSP_CYCLES), before the next slot. A port joins the turn a cycle
  // after its first stalled cycle. CRD_STALLED reads the egress flags
  // themselves, which are registers, so that the bit follows the stall in
  // the same cycle.
  localparam int unsigned SLOT_W = $clog2(STALL_SLOT_CYCLES);
  localparam int unsigned STALL_RSP_CYCLES = 7;

  logic [NUM_PORTS-1:0] stalled;
  logic [NUM_PORTS-1:0] stalled_q;
  logic [NUM_PORTS-1:0] stall_room;
  logic [NUM_PORTS-1:0] stall_room_q;
  logic [SLOT_W-1:0] slot_count_q;
  logic slot_open;
  logic [NUM_PORTS-1:0] slot_pick;
  logic [$clog2(NUM_PORTS)-1:0] unused_slot_idx;
  logic unused_slot_any;
  logic [NUM_PORTS-1:0] stall_slot_q;
  stall_rsp_t stall_rsp_out[NUM_PORTS];
  stall_rsp_t stall_rsp_port_q[NUM_PORTS];
  stall_rsp_t stall_rsp_d, stall_rsp_q;

  assign slot_open = slot_count_q == '0 && stall_room_q == '1;

  csw_rr_arb #(
      .N(NUM_PORTS)
  ) u_slot_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_n),
      .req_i   (stalled_q),
      .update_i(slot_open),
      .gnt_o   (slot_pick),
      .idx_o   (unused_slot_idx),
      .any_o   (unused_slot_any)
  );

  // Responses, at most one valid, and an idle port's copy is all zero
  always_comb begin
    stall_rsp_d = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      stall_rsp_d |= stall_rsp_port_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      stall_room_q <= '0;
      stalled_q <= '0;
      slot_count_q <= '0;
      stall_slot_q <= '0;
      stall_rsp_q <= '0;
    end else begin
      stall_room_q <= stall_room;
      stalled_q <= stalled;
      slot_count_q <= slot_count_q + 1'b1;
      stall_slot_q <= slot_open ? slot_pick : '0;
      stall_rsp_q <= stall_rsp_d;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stall_rsp
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        stall_rsp_port_q[p] <= '0;
      end else begin
        stall_rsp_port_q[p] <= stall_rsp_out[p];
      end
    end
  end

  // Registers
  csr_ctrl_t csr;
  logic route_we;
  logic [$clog2(ROUTE_ENTRIES)-1:0] route_index;
  route_entry_t route_entry;
  logic [NUM_ERR_TYPES-1:0] err_status_clear;
  logic [NUM_ERR_TYPES-1:0] err_count_clear;
  logic err_capture_clear;
  logic [NUM_ERR_TYPES-1:0] err_irq_enable;
  logic [NUM_ERR_TYPES-1:0] err_status;
  logic [15:0] err_count[NUM_ERR_TYPES];
  logic err_capture_valid;
  err_e err_capture_type;
  logic [PORT_W-1:0] err_capture_port;
  logic err_capture_tx;
  cls_e err_capture_cls;
  hdr_t err_capture_hdr;
  logic [NUM_PORTS-1:0] rx_flit;
  logic [NUM_PORTS-1:0] tx_flit;
  logic [NUM_PORTS-1:0] rx_flit_q;
  logic [NUM_PORTS-1:0] tx_flit_q;
  agent_cfg_t agent[NUM_AGENTS];
  logic sf_broadcast;
  logic sf_init;
  logic [NUM_SLICES-1:0] sf_init_done;
  logic [NUM_SLICES-1:0] sf_uncorr;
  logic [NUM_SLICES-1:0] sf_bi_timeout;
  logic [MAX_MIDDLE-1:0] fence;
  logic [MAX_MIDDLE-1:0] fence_empty;

  // Unit flags for the register block, registered before its counters and
  // read mux
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      rx_flit_q <= '0;
      tx_flit_q <= '0;
    end else begin
      rx_flit_q <= rx_flit;
      tx_flit_q <= tx_flit;
    end
  end

  csw_regs #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W       (FLIT_W),
      .FABRIC       (FABRIC),
      .SF_ENTRIES   (SF_ENTRIES),
      .NUM_AGENTS   (NUM_AGENTS)
  ) u_regs (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .rst_pin_ni         (rst_pin_n),
      .paddr_i            (paddr_i),
      .psel_i             (psel_i),
      .penable_i          (penable_i),
      .pwrite_i           (pwrite_i),
      .pwdata_i           (pwdata_i),
      .pstrb_i            (pstrb_i),
      .pprot_i            (pprot_i),
      .prdata_o           (prdata_o),
      .pready_o           (pready_o),
      .pslverr_o          (pslverr_o),
      .csr_o              (csr),
      .route_we_o         (route_we),
      .route_index_o      (route_index),
      .route_entry_o      (route_entry),
      .err_status_clear_o (err_status_clear),
      .err_count_clear_o  (err_count_clear),
      .err_capture_clear_o(err_capture_clear),
      .err_irq_enable_o   (err_irq_enable),
      .err_status_i       (err_status),
      .err_count_i        (err_count),
      .err_capture_valid_i(err_capture_valid),
      .err_capture_type_i (err_capture_type),
      .err_capture_port_i (err_capture_port),
      .err_capture_tx_i   (err_capture_tx),
      .err_capture_cls_i  (err_capture_cls),
      .err_capture_hdr_i  (err_capture_hdr),
      .rx_flit_i          (rx_flit_q),
      .tx_flit_i          (tx_flit_q),
      .agent_o            (agent),
      .sf_broadcast_o     (sf_broadcast),
      .sf_init_o          (sf_init),
      .sf_init_done_i     (sf_init_done),
      .sf_uncorr_i        (sf_uncorr),
      .sf_bi_timeout_i    (sf_bi_timeout),
      .fence_o            (fence),
      .fence_empty_i      (fence_empty),
      .crd_stalled_i      (stalled)
  );

  // Error containment, sources are rx ports, then tx ports, then slices.
  // Each source is registered before the log's logic.
  err_evt_t err_evt[NUM_ERR_SRC];
  err_evt_t err_evt_q[NUM_ERR_SRC];

  for (genvar s = 0; s < NUM_ERR_SRC; s++) begin : g_err_evt
    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        err_evt_q[s] <= '0;
      end else begin
        err_evt_q[s] <= err_evt[s];
      end
    end
  end

  csw_err #(
      .NUM_SRC(NUM_ERR_SRC),
      .NUM_RX (NUM_PORTS)
  ) u_err (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .rst_pin_ni     (rst_pin_n),
      .err_i          (err_evt_q),
      .status_clear_i (err_status_clear),
      .count_clear_i  (err_count_clear),
      .capture_clear_i(err_capture_clear),
      .irq_enable_i   (err_irq_enable),
      .status_o       (err_status),
      .count_o        (err_count),
      .capture_valid_o(err_capture_valid),
      .capture_type_o (err_capture_type),
      .capture_port_o (err_capture_port),
      .capture_tx_o   (err_capture_tx),
      .capture_cls_o  (err_capture_cls),
      .capture_hdr_o  (err_capture_hdr),
      .irq_o          (irq_o)
  );

  // Fabric nets
  alloc_req_t alloc_req[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  alloc_gnt_t alloc_gnt[NUM_PORTS];
  logic alloc_gnt_voq[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  buf_crd_t buf_crd[NUM_PORTS];
  fab_meta_t in_meta[NUM_PORTS];
  logic [FLIT_W-1:0] in_data[NUM_PORTS];
  fab_meta_t out_meta[NUM_PORTS];
  logic [FLIT_W-1:0] out_data[NUM_PORTS];
  // Published egress credit, by egress and then ingress as each egress
  // drives it, and by ingress and then egress as each ingress reads it
  logic [5:0] egr_credit_out[NUM_PORTS][NUM_PORTS][NUM_CLASSES];
  logic [5:0] egr_credit[NUM_PORTS][NUM_PORTS][NUM_CLASSES];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_egr_credit
    for (genvar q = 0; q < NUM_PORTS; q++) begin : g_ingress
      assign egr_credit[q][p] = egr_credit_out[p][q];
    end
  end
  gen_msg_t turn_msg[NUM_PORTS];
  logic turn_ready[NUM_PORTS];

  // Coherence nets
  coh_op_t coh_op[NUM_PORTS];
  logic coh_op_ready[NUM_PORTS];
  coh_op_t coh_lkp[NUM_PORTS][NUM_SLICES];
  logic [NUM_SLICES-1:0] coh_lkp_ready[NUM_PORTS];
  coh_rel_t coh_rel[NUM_PORTS];
  gen_msg_t snp_msg[NUM_PORTS][NUM_SLICES];
  logic [1:0] snp_cancel[NUM_PORTS][NUM_SLICES];
  logic snp_pop[NUM_PORTS][NUM_SLICES];
  gen_msg_t rsp_msg[NUM_PORTS][NUM_SLICES];
  logic rsp_ready[NUM_PORTS][NUM_SLICES];
  depart_t depart[NUM_PORTS];
  logic cmp_hold[NUM_PORTS];

  if (FILTER) begin : g_filter
    agent_cfg_t [MAX_AGENTS-1:0] agent_cfg;
    coh_op_t upd_op[NUM_SLICES];
    coh_op_t snp_op[NUM_SLICES];
    coh_op_t lkp_op[NUM_SLICES];
    logic [NUM_SLICES-1:0] upd_ready;
    logic [NUM_SLICES-1:0] snp_ready;
    logic [NUM_SLICES-1:0] lkp_ready;
    slice_rel_t slice_rel[NUM_SLICES];
    logic [NUM_SLICES-1:0] slice_rel_ready;

    always_comb begin
      agent_cfg = '0;
      for (int unsigned i = 0; i < NUM_AGENTS; i++) begin
        agent_cfg[i] = agent[i];
      end
    end

    csw_coh_net #(
        .NUM_PORTS    (NUM_PORTS),
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .NUM_AGENTS   (NUM_AGENTS)
    ) u_coh_net (
        .clk_i            (clk_i),
        .rst_ni           (rst_n),
        .op_i             (coh_op),
        .op_ready_o       (coh_op_ready),
        .op_lkp_i         (coh_lkp),
        .op_lkp_ready_o   (coh_lkp_ready),
        .depart_i         (depart),
        .cmp_hold_o       (cmp_hold),
        .rel_o            (coh_rel),
        .agent_cfg_i      (agent_cfg),
        .upd_op_o         (upd_op),
        .upd_ready_i      (upd_ready),
        .snp_op_o         (snp_op),
        .snp_ready_i      (snp_ready),
        .lkp_op_o         (lkp_op),
        .lkp_ready_i      (lkp_ready),
        .slice_rel_i      (slice_rel),
        .slice_rel_ready_o(slice_rel_ready)
    );

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      hdr_t copy_hdr;
      logic [NUM_PORTS-1:0] copy_valid;
      logic [1:0] copy_cancel[NUM_PORTS];
      logic [NUM_PORTS-1:0] copy_pop;
      gen_msg_t slice_rsp;
      logic [NUM_PORTS-1:0] slice_rsp_valid;
      logic [NUM_PORTS-1:0] slice_rsp_ready;

      csw_slice #(
          .SLICE     (s),
          .NUM_PORTS (NUM_PORTS),
          .FLIT_W    (FLIT_W),
          .SF_ENTRIES(SF_ENTRIES),
          .NUM_AGENTS(NUM_AGENTS)
      ) u_slice (
          .clk_i          (clk_i),
          .rst_ni         (rst_n),
          .upd_op_i       (upd_op[s]),
          .upd_ready_o    (upd_ready[s]),
          .snp_op_i       (snp_op[s]),
          .snp_ready_o    (snp_ready[s]),
          .lkp_op_i       (lkp_op[s]),
          .lkp_ready_o    (lkp_ready[s]),
          .rel_o          (slice_rel[s]),
          .rel_ready_i    (slice_rel_ready[s]),
          .agent_cfg_i    (agent_cfg),
          .route_we_i     (route_we),
          .route_index_i  (route_index),
          .route_entry_i  (route_entry),
          .sf_bcast_i     (sf_broadcast),
          .sf_init_i      (sf_init),
          .sf_init_done_o (sf_init_done[s]),
          .sf_uncorr_o    (sf_uncorr[s]),
          .sf_bi_timeout_o(sf_bi_timeout[s]),
          .trk_timeout_i  (csr.trk_timeout),
          .err_evt_o      (err_evt[2*NUM_PORTS+s]),
          .copy_hdr_o     (copy_hdr),
          .copy_valid_o   (copy_valid),
          .copy_cancel_o  (copy_cancel),
          .copy_pop_i     (copy_pop),
          .rsp_msg_o      (slice_rsp),
          .rsp_valid_o    (slice_rsp_valid),
          .rsp_ready_i    (slice_rsp_ready)
      );

      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
        assign snp_msg[p][s].valid = copy_valid[p];
        assign snp_msg[p][s].cls   = CLS_SNP;
        assign snp_msg[p][s].hdr   = copy_hdr;
        assign snp_cancel[p][s]    = copy_cancel[p];
        assign copy_pop[p]         = snp_pop[p][s];
        assign rsp_msg[p][s].valid = slice_rsp_valid[p];
        assign rsp_msg[p][s].cls   = slice_rsp.cls;
        assign rsp_msg[p][s].hdr   = slice_rsp.hdr;
        assign slice_rsp_ready[p]  = rsp_ready[p][s];
      end

      logic unused_rsp_valid;
      assign unused_rsp_valid = slice_rsp.valid;
    end

    if (NUM_AGENTS < MAX_AGENTS) begin : g_unused_agents
      logic unused_agent_cfg;
      assign unused_agent_cfg = ^agent_cfg[MAX_AGENTS-1:NUM_AGENTS];
    end
  end else begin : g_no_filter
    // Without a filter no operation is accepted, nothing is released and no
    // slice message reaches an egress.
    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign coh_op_ready[p] = 1'b0;
      assign coh_lkp_ready[p] = '0;
      assign cmp_hold[p] = 1'b0;
      assign coh_rel[p] = '0;
      for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
        assign snp_msg[p][s] = '0;
        assign snp_cancel[p][s] = '0;
        assign rsp_msg[p][s] = '0;
      end
    end

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
      assign err_evt[2*NUM_PORTS+s] = '0;
    end

    assign sf_init_done  = '0;
    assign sf_uncorr     = '0;
    assign sf_bi_timeout = '0;

    logic unused_slice;

    always_comb begin
      unused_slice = sf_broadcast ^ sf_init;
      for (int unsigned i = 0; i < NUM_AGENTS; i++) begin
        unused_slice ^= ^agent[i];
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        unused_slice ^= ^coh_op[p];
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          unused_slice ^= snp_pop[p][s] ^ rsp_ready[p][s] ^ (^coh_lkp[p][s]);
        end
      end
    end
  end

  // Ingress
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ingress
    csw_ingress #(
        .NUM_PORTS    (NUM_PORTS),
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .FLIT_W       (FLIT_W),
        .PORT_ID      (p),
        .FILTER       (FILTER),
        .GNT_REG      (1'b1),
        .OFFER_PINS   (FABRIC != 0)
    ) u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .rst_pin_ni     (rst_pin_n),
        .link_up_i      (link_up_q[p]),
        .rx_valid_i     (rx_valid_i[p]),
        .rx_data_i      (rx_data_i[p]),
        .rx_side_i      (rx_side_i[p]),
        .rx_crd_valid_o (rx_crd_valid_o[p]),
        .rx_crd_o       (rx_crd_o[p]),
        .route_we_i     (route_we),
        .route_index_i  (route_index),
        .route_entry_i  (route_entry),
        .egr_credit_i   (egr_credit[p]),
        .csr_i          (csr),
        .tick_i         (tick_q[p]),
        .alloc_req_o    (alloc_req[p]),
        .alloc_gnt_i    (alloc_gnt[p]),
        .alloc_gnt_voq_i(alloc_gnt_voq[p]),
        .depart_i       (depart),
        .fab_meta_o     (in_meta[p]),
        .fab_data_o     (in_data[p]),
        .turn_msg_o     (turn_msg[p]),
        .turn_ready_i   (turn_ready[p]),
        .err_o          (err_evt[p]),
        .rx_flit_o      (rx_flit[p]),
        .coh_op_o       (coh_op[p]),
        .coh_op_ready_i (coh_op_ready[p]),
        .coh_lkp_o      (coh_lkp[p]),
        .coh_lkp_ready_i(coh_lkp_ready[p]),
        .coh_rel_i      (coh_rel[p])
    );
  end

  // Allocation and crossbar
  if (FABRIC == 0) begin : g_flat
    csw_alloc #(
        .NUM_IN       (NUM_PORTS),
        .NUM_OUT      (NUM_PORTS),
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .GNT_REG      (1'b1)
    ) u_alloc (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .req_i         (alloc_req),
        .gnt_o         (alloc_gnt),
        .gnt_voq_o     (alloc_gnt_voq),
        .buf_crd_i     (buf_crd),
        .class_weight_i(csr.class_weight)
    );

    csw_xbar #(
        .NUM_IN (NUM_PORTS),
        .NUM_OUT(NUM_PORTS),
        .FLIT_W (FLIT_W)
    ) u_xbar (
        .clk_i     (clk_i),
        .rst_ni    (rst_n),
        .in_meta_i (in_meta),
        .in_data_i (in_data),
        .out_meta_o(out_meta),
        .out_data_o(out_data)
    );

    // No middle elements, so the fence bits are unused
    assign fence_empty = '0;

    logic unused_fence;
    assign unused_fence = ^fence;
  end else begin : g_multistage
    csw_fab #(
        .NUM_PORTS    (NUM_PORTS),
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .FLIT_W       (FLIT_W)
    ) u_fab (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .age_limit_i    (csr.age_limit),
        .tick_i         (tick_q[NUM_PORTS]),
        .class_weight_i (csr.class_weight),
        .fence_i        (fence),
        .empty_o        (fence_empty),
        .alloc_req_i    (alloc_req),
        .alloc_gnt_o    (alloc_gnt),
        .alloc_gnt_voq_o(alloc_gnt_voq),
        .in_meta_i      (in_meta),
        .in_data_i      (in_data),
        .out_meta_o     (out_meta),
        .out_data_o     (out_data),
        .buf_crd_i      (buf_crd)
    );

  end

  // Egress
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_egress
    csw_egress #(
        .NUM_PORTS    (NUM_PORTS),
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .FLIT_W       (FLIT_W),
        .PORT_ID      (p)
    ) u_egress (
        .clk_i         (clk_i),
        .rst_ni        (rst_n),
        .rst_pin_ni    (rst_pin_n),
        .link_up_i     (link_up_egress_q[p]),
        .cmp_hold_i    (cmp_hold[p]),
        .tick_i        (egress_tick_q[p]),
        .fab_meta_i    (out_meta[p]),
        .fab_data_i    (out_data[p]),
        .buf_crd_o     (buf_crd[p]),
        .tx_valid_o    (tx_valid_o[p]),
        .tx_data_o     (tx_data_o[p]),
        .tx_side_o     (tx_side_o[p]),
        .tx_crd_valid_i(tx_crd_valid_i[p]),
        .tx_crd_i      (tx_crd_i[p]),
        .egr_credit_o  (egr_credit_out[p]),
        .csr_i         (csr),
        .turn_msg_i    (turn_msg[p]),
        .turn_ready_o  (turn_ready[p]),
        .snp_msg_i     (snp_msg[p]),
        .snp_cancel_i  (snp_cancel[p]),
        .snp_pop_o     (snp_pop[p]),
        .rsp_msg_i     (rsp_msg[p]),
        .rsp_ready_o   (rsp_ready[p]),
        .stall_slot_i  (stall_slot_q[p]),
        .stall_rsp_o   (stall_rsp_out[p]),
        .stall_rsp_i   (stall_rsp_q),
        .stall_room_o  (stall_room[p]),
        .stalled_o     (stalled[p]),
        .depart_o      (depart[p]),
        .err_o         (err_evt[NUM_PORTS+p]),
        .tx_flit_o     (tx_flit[p])
    );
  end

  // Checks
  `CSW_ASSERT(TickPeriod, tick_q[0] |-> tick_count_q == '0, clk_i, rst_n)
  // Reset checks hold while the synchronizer keeps reset after rst_ni has
  // risen. At the very first edge of a simulation from a random state the
  // flops have not seen a reset edge yet, so the window with rst_ni low is
  // left out.
  `CSW_ASSERT(PreadyLowInReset, rst_ni && !rst_n |-> !pready_o, clk_i, 1'b1)

  `CSW_ASSERT(LinkUpFollowsReady, link_up_q == $past(link_ready_q & partner_ready), clk_i, rst_n)
  `CSW_ASSERT(LinkUpCopiesAgree, link_up_egress_q == link_up_q, clk_i, rst_n)
  `CSW_ASSERT(OneSlot, $onehot0(stall_slot_q), clk_i, rst_n)
  `CSW_ASSERT(SlotOnlyStalled, (stall_slot_q & ~$past(stalled_q)) == '0, clk_i, rst_n)

  // The next slot must find the response of the last one in the room flags
  `CSW_ASSERT_INIT(SlotAfterResponse, STALL_SLOT_CYCLES > STALL_RSP_CYCLES)

  logic [NUM_PORTS-1:0] stall_rsp_out_valid;
  logic [NUM_PORTS-1:0] stall_rsp_valid;
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_stall_rsp_valid
    assign stall_rsp_out_valid[p] = stall_rsp_out[p].valid;
    assign stall_rsp_valid[p] = stall_rsp_port_q[p].valid;
    `CSW_ASSERT(StallResponseCopyIdle,
                !stall_rsp_port_q[p].valid |-> stall_rsp_port_q[p] == '0, clk_i, rst_n)
  end
  `CSW_ASSERT(OneStallResponse, $onehot0(stall_rsp_valid), clk_i, rst_n)
  `CSW_ASSERT(StallResponseBusValid, !stall_rsp_q.valid |-> stall_rsp_q == '0, clk_i, rst_n)
  `CSW_ASSERT(SlotNoResponseInFlight,
              slot_open |-> stall_rsp_out_valid == '0 && stall_rsp_valid == '0 && !stall_rsp_q.valid,
              clk_i, rst_n)

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    `CSW_ASSERT(QuietInReset,
                rst_ni && !rst_n |-> !link_ready_o[p] && !tx_valid_o[p] && !rx_crd_valid_o[p],
                clk_i, 1'b1)
  end

endmodule
