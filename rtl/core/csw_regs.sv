// APB4 register block: control, route table access, error log and port counters
//
// Every access completes in its first access cycle. We decode and read in the
// setup cycle and register prdata and pslverr, so the access cycle only drives
// flops, and the wide read mux gets a cycle of its own. Writes take effect at
// the end of the access cycle. pready stays low until the first clock after
// reset, which also holds an access that was started during reset.
`include "csw_assert.svh"

module csw_regs
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W        = 512,
    parameter int unsigned FABRIC        = 0,
    parameter int unsigned SF_ENTRIES    = 131072,
    parameter int unsigned NUM_AGENTS    = 16
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Reset of the APB output registers, asserted and released at clock edges
    input  logic                                     rst_pin_ni,
    // APB4
    input  logic         [                     15:0] paddr_i,
    input  logic                                     psel_i,
    input  logic                                     penable_i,
    input  logic                                     pwrite_i,
    input  logic         [                     31:0] pwdata_i,
    input  logic         [                      3:0] pstrb_i,
    input  logic         [                      2:0] pprot_i,
    output logic         [                     31:0] prdata_o,
    output logic                                     pready_o,
    output logic                                     pslverr_o,
    // Control
    output csr_ctrl_t                                csr_o,
    // Route table
    output logic                                     route_we_o,
    output logic         [$clog2(ROUTE_ENTRIES)-1:0] route_index_o,
    output route_entry_t                             route_entry_o,
    // Error log
    output logic         [        NUM_ERR_TYPES-1:0] err_status_clear_o,
    output logic         [        NUM_ERR_TYPES-1:0] err_count_clear_o,
    output logic                                     err_capture_clear_o,
    output logic         [        NUM_ERR_TYPES-1:0] err_irq_enable_o,
    input  logic         [        NUM_ERR_TYPES-1:0] err_status_i,
    input  logic         [                     15:0] err_count_i        [NUM_ERR_TYPES],
    input  logic                                     err_capture_valid_i,
    input  err_e                                     err_capture_type_i,
    input  logic         [               PORT_W-1:0] err_capture_port_i,
    input  logic                                     err_capture_tx_i,
    input  cls_e                                     err_capture_cls_i,
    input  hdr_t                                     err_capture_hdr_i,
    // Port flit counters
    input  logic         [            NUM_PORTS-1:0] rx_flit_i,
    input  logic         [            NUM_PORTS-1:0] tx_flit_i,
    // Agent table and filter control
    output agent_cfg_t                                   agent_o            [NUM_AGENTS],
    output logic                                     sf_broadcast_o,
    output logic                                     sf_init_o,
    input  logic         [           NUM_SLICES-1:0] sf_init_done_i,
    input  logic         [           NUM_SLICES-1:0] sf_uncorr_i,
    input  logic         [           NUM_SLICES-1:0] sf_bi_timeout_i,
    // Middle-element fences of the multistage fabric
    output logic         [           MAX_MIDDLE-1:0] fence_o,
    input  logic         [           MAX_MIDDLE-1:0] fence_empty_i,
    // Tx ports stalled for credit
    input  logic         [            NUM_PORTS-1:0] crd_stalled_i
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned ROUTE_INDEX_W = $clog2(ROUTE_ENTRIES);
  localparam int unsigned PORT_COUNT_W = 32;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ERR_INDEX_W = $clog2(NUM_ERR_TYPES);
  localparam int unsigned ERR_INDEX_SLOTS = 2 ** ERR_INDEX_W;
  localparam int unsigned CAP_HDR_WORDS = HDR_W / DATA_W;
  localparam bit FILTER = SF_ENTRIES != 0;
  localparam int unsigned AGENT_INDEX_W = $clog2(MAX_AGENTS);

  // Reset values
  localparam logic [31:0] CLASS_WEIGHT_RESET = CSR_CTRL_RESET.class_weight;
  localparam logic [7:0] AGE_LIMIT_RESET = CSR_CTRL_RESET.age_limit;
  localparam logic [15:0] HEAD_TIMEOUT_RESET = CSR_CTRL_RESET.head_timeout;
  localparam logic [15:0] TRK_TIMEOUT_RESET = CSR_CTRL_RESET.trk_timeout;
  localparam logic [15:0] CRD_TIMEOUT_RESET = CSR_CTRL_RESET.crd_timeout;

  // Fence registers and the middle elements they cover
  localparam logic [15:0] REG_FENCE = REG_FENCE_BASE;
  localparam logic [15:0] REG_FENCE_EMPTY = REG_FENCE_BASE + 16'h4;
  localparam int unsigned NUM_MIDDLE = FABRIC == 1 ? NUM_PORTS / 8 : 0;
  localparam logic [MAX_MIDDLE-1:0] FENCE_MASK = MAX_MIDDLE'((1 << NUM_MIDDLE) - 1);

  // Build identification
  localparam logic [31:0] BUILD0_VALUE = {
    10'd0,
    6'(NUM_AGENTS),
    2'd0,
    FABRIC == 1,
    FLIT_W == 512,
    1'b0,
    3'(VCS_PER_CLASS),
    2'd0,
    6'(NUM_PORTS)
  };
  localparam logic [31:0] BUILD1_VALUE = {22'd0, 10'(SF_ENTRIES >> 10)};

  // ERR_CAP_INFO fields
  localparam int unsigned CAP_VALID_BIT = 31;

  // AGENT, SF_CTRL and SF_STATUS fields
  localparam int unsigned AGENT_PORT_LSB = 8;
  localparam int unsigned AGENT_VALID_BIT = 31;
  localparam int unsigned SF_CTRL_BCAST_BIT = 0;
  localparam int unsigned SF_CTRL_INIT_BIT = 1;

  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_BUILD0,
    SEL_BUILD1,
    SEL_CLASS_WEIGHT,
    SEL_AGE_LIMIT,
    SEL_HEAD_TIMEOUT,
    SEL_TRK_TIMEOUT,
    SEL_CRD_TIMEOUT,
    SEL_CRD_STALLED,
    SEL_ERR_STATUS,
    SEL_ERR_IRQ_EN,
    SEL_ERR_CAP_INFO,
    SEL_ERR_CAP_HDR,
    SEL_ERR_COUNT,
    SEL_ROUTE,
    SEL_PORT_RX,
    SEL_PORT_TX,
    SEL_AGENT,
    SEL_SF_CTRL,
    SEL_SF_STATUS,
    SEL_FENCE,
    SEL_FENCE_EMPTY
  } reg_sel_e;

  // Address decode
  reg_sel_e sel;
  logic [ROUTE_INDEX_W-1:0] route_index;
  logic [PORT_W-1:0] port_index;
  logic [1:0] cap_hdr_index;
  logic [ERR_INDEX_W-1:0] err_index;
  logic [AGENT_INDEX_W-1:0] agent_index;

  assign agent_index   = paddr_i[2+:AGENT_INDEX_W];
  assign route_index   = paddr_i[2+:ROUTE_INDEX_W];
  assign port_index    = paddr_i[3+:PORT_W];
  assign cap_hdr_index = paddr_i[3:2];
  assign err_index     = paddr_i[2+:ERR_INDEX_W];

  always_comb begin
    sel = SEL_NONE;
    if (paddr_i[1:0] == 2'b00) begin
      case (paddr_i[15:8])
        8'h00: begin
          if (paddr_i[7:4] == 4'h5) begin
            sel = SEL_ERR_CAP_HDR;
          end else if (paddr_i[7] && paddr_i[6:2] < 5'(NUM_ERR_TYPES)) begin
            sel = SEL_ERR_COUNT;
          end else begin
            case (paddr_i[7:0])
              REG_ID[7:0]:           sel = SEL_ID;
              REG_BUILD0[7:0]:       sel = SEL_BUILD0;
              REG_BUILD1[7:0]:       sel = SEL_BUILD1;
              REG_CLASS_WEIGHT[7:0]: sel = SEL_CLASS_WEIGHT;
              REG_AGE_LIMIT[7:0]:    sel = SEL_AGE_LIMIT;
              REG_HEAD_TIMEOUT[7:0]: sel = SEL_HEAD_TIMEOUT;
              REG_TRK_TIMEOUT[7:0]:  sel = SEL_TRK_TIMEOUT;
              REG_CRD_TIMEOUT[7:0]:  sel = SEL_CRD_TIMEOUT;
              REG_CRD_STALLED[7:0]:  sel = SEL_CRD_STALLED;
              REG_ERR_STATUS[7:0]:   sel = SEL_ERR_STATUS;
              REG_ERR_IRQ_EN[7:0]:   sel = SEL_ERR_IRQ_EN;
              REG_ERR_CAP_INFO[7:0]: sel = SEL_ERR_CAP_INFO;
              default:               sel = SEL_NONE;
            endcase
          end
        end
        REG_ROUTE[15:8]: sel = SEL_ROUTE;
        REG_PORT_COUNT[15:8]: begin
          if (32'(port_index) < NUM_PORTS) begin
            sel = paddr_i[2] ? SEL_PORT_TX : SEL_PORT_RX;
          end
        end
        REG_AGENT[15:8]: begin
          if (FILTER && paddr_i[7] == 1'b0 && 32'(agent_index) < NUM_AGENTS) begin
            sel = SEL_AGENT;
          end
        end
        REG_SF_BASE[15:8]: begin
          if (FILTER && paddr_i[7:0] == REG_SF_CTRL[7:0]) begin
            sel = SEL_SF_CTRL;
          end else if (FILTER && paddr_i[7:0] == REG_SF_STATUS[7:0]) begin
            sel = SEL_SF_STATUS;
          end
        end
        default: sel = SEL_NONE;
      endcase
      // Fence registers, in multistage builds only
      if (FABRIC == 1 && paddr_i == REG_FENCE) begin
        sel = SEL_FENCE;
      end
      if (FABRIC == 1 && paddr_i == REG_FENCE_EMPTY) begin
        sel = SEL_FENCE_EMPTY;
      end
    end
  end

  // Access phases
  logic ready_q;
  logic setup_phase;
  logic access_phase;
  logic access;
  logic write;
  logic setup_or_wait;

  assign setup_phase   = psel_i && !penable_i;
  assign access_phase  = psel_i && penable_i;
  assign access        = access_phase && ready_q;
  assign write         = access && pwrite_i;
  assign setup_or_wait = setup_phase || (access_phase && !ready_q);

  // Pin registers, here and for the read data, cleared synchronously so that
  // the APB outputs change only at clock edges, also when the reset falls
  // between them. Ready drops with the logic's reset from the next edge.
  always_ff @(posedge clk_i) begin
    if (!rst_pin_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= rst_ni;
    end
  end

  // The write decode is registered in the setup cycle, which APB allows
  // because the address holds through the access. This keeps paddr out of
  // the counter and route-table update paths.
  reg_sel_e write_sel_q;
  logic [ROUTE_INDEX_W-1:0] write_route_index_q;
  logic [PORT_W-1:0] write_port_q;
  logic [ERR_INDEX_W-1:0] write_err_index_q;
  logic [AGENT_INDEX_W-1:0] write_agent_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_sel_q         <= SEL_NONE;
      write_route_index_q <= '0;
      write_port_q        <= '0;
      write_err_index_q   <= '0;
      write_agent_index_q <= '0;
    end else if (setup_or_wait) begin
      write_sel_q         <= sel;
      write_route_index_q <= route_index;
      write_port_q        <= port_index;
      write_err_index_q   <= err_index;
      write_agent_index_q <= agent_index;
    end
  end

  // Control registers
  logic [31:0] class_weight_q;
  logic [7:0] age_limit_q;
  logic [15:0] head_timeout_q;
  logic [15:0] trk_timeout_q;
  logic [15:0] crd_timeout_q;
  logic [NUM_ERR_TYPES-1:0] irq_enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_weight_q <= CLASS_WEIGHT_RESET;
      age_limit_q    <= AGE_LIMIT_RESET;
      head_timeout_q <= HEAD_TIMEOUT_RESET;
      trk_timeout_q  <= TRK_TIMEOUT_RESET;
      crd_timeout_q  <= CRD_TIMEOUT_RESET;
      irq_enable_q   <= '0;
    end else if (write) begin
      case (write_sel_q)
        SEL_CLASS_WEIGHT: class_weight_q <= pwdata_i;
        SEL_AGE_LIMIT:    age_limit_q <= pwdata_i[7:0];
        SEL_HEAD_TIMEOUT: head_timeout_q <= pwdata_i[15:0];
        SEL_TRK_TIMEOUT:  trk_timeout_q <= pwdata_i[15:0];
        SEL_CRD_TIMEOUT:  crd_timeout_q <= pwdata_i[15:0];
        SEL_ERR_IRQ_EN:   irq_enable_q <= pwdata_i[NUM_ERR_TYPES-1:0];
        default:          ;
      endcase
    end
  end

  // Fences
  logic [MAX_MIDDLE-1:0] fence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_q <= '0;
    end else if (write && write_sel_q == SEL_FENCE) begin
      fence_q <= pwdata_i[MAX_MIDDLE-1:0] & FENCE_MASK;
    end
  end

  assign fence_o = fence_q;

  assign csr_o.class_weight = class_weight_q;
  assign csr_o.age_limit    = age_limit_q;
  assign csr_o.head_timeout = head_timeout_q;
  assign csr_o.trk_timeout  = trk_timeout_q;
  assign csr_o.crd_timeout  = crd_timeout_q;

  // Route table. The table here serves reads only. Every ingress and slice
  // keeps a copy for routing, written from the registered write below, so
  // that the broadcast across the die leaves from a register.
  logic route_write;
  route_entry_t route_write_entry;
  route_entry_t route_q[ROUTE_ENTRIES];
  logic route_we_q;
  logic [ROUTE_INDEX_W-1:0] route_index_q;
  route_entry_t route_entry_q;

  assign route_write = write && write_sel_q == SEL_ROUTE;
  assign route_write_entry = route_entry_t'(pwdata_i[$bits(route_entry_t)-1:0]);

  for (genvar d = 0; d < ROUTE_ENTRIES; d++) begin : g_route
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        route_q[d] <= '0;
      end else if (route_write && write_route_index_q == ROUTE_INDEX_W'(d)) begin
        route_q[d] <= route_write_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_we_q    <= 1'b0;
      route_index_q <= '0;
      route_entry_q <= '0;
    end else begin
      route_we_q <= route_write;
      if (route_write) begin
        route_index_q <= write_route_index_q;
        route_entry_q <= route_write_entry;
      end
    end
  end

  assign route_we_o    = route_we_q;
  assign route_index_o = route_index_q;
  assign route_entry_o = route_entry_q;

  // Error log writes
  always_comb begin
    err_count_clear_o = '0;
    for (int unsigned t = 0; t < NUM_ERR_TYPES; t++) begin
      err_count_clear_o[t] = write && write_sel_q == SEL_ERR_COUNT && 32'(write_err_index_q) == t;
    end
  end

  assign err_status_clear_o  = (write && write_sel_q == SEL_ERR_STATUS) ? pwdata_i[NUM_ERR_TYPES-1:0] : '0;
  assign err_capture_clear_o = write && write_sel_q == SEL_ERR_CAP_INFO && pwdata_i[CAP_VALID_BIT];
  assign err_irq_enable_o = irq_enable_q;

  // Port flit counters, wrapping, a write clears and wins over a flit
  logic [NUM_PORTS-1:0][PORT_COUNT_W-1:0] rx_count_q, tx_count_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam logic [PORT_W-1:0] PORT = PORT_W'(p);

    logic rx_clear, tx_clear;

    assign rx_clear = write && write_sel_q == SEL_PORT_RX && write_port_q == PORT;
    assign tx_clear = write && write_sel_q == SEL_PORT_TX && write_port_q == PORT;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        rx_count_q[p] <= '0;
      end else if (rx_clear) begin
        rx_count_q[p] <= '0;
      end else if (rx_flit_i[p]) begin
        rx_count_q[p] <= rx_count_q[p] + 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tx_count_q[p] <= '0;
      end else if (tx_clear) begin
        tx_count_q[p] <= '0;
      end else if (tx_flit_i[p]) begin
        tx_count_q[p] <= tx_count_q[p] + 1'b1;
      end
    end
  end

  // Agent table and filter control
  logic [DATA_W-1:0] agent_word;
  logic [DATA_W-1:0] sf_ctrl_word;
  logic [DATA_W-1:0] sf_status_word;

  if (FILTER) begin : g_filter
    agent_cfg_t agent_q[NUM_AGENTS];
    logic broadcast_d, broadcast_q;
    logic uncorr_seen_q;
    logic bi_timeout_seen_q;
    logic init_q;
    logic init_pending_q;
    logic init_done;
    logic ctrl_write;
    logic enter;
    logic leave;

    for (genvar i = 0; i < NUM_AGENTS; i++) begin : g_agent
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          agent_q[i] <= '0;
        end else if (write && write_sel_q == SEL_AGENT && 32'(write_agent_index_q) == i) begin
          agent_q[i].node  <= pwdata_i[NODE_W-1:0];
          agent_q[i].port  <= pwdata_i[AGENT_PORT_LSB+:PORT_W];
          agent_q[i].valid <= pwdata_i[AGENT_VALID_BIT];
        end
      end

      // An agent behind a port the build does not have is not configured
      assign agent_o[i].node  = agent_q[i].node;
      assign agent_o[i].port  = agent_q[i].port;
      assign agent_o[i].valid = agent_q[i].valid && 32'(agent_q[i].port) < NUM_PORTS;
    end

    // Broadcast mode. Hardware events and a write of 1 enter it, and they
    // win over a write of 0 in the same cycle. A write of 0 ends it only once
    // the sweep is done.
    assign ctrl_write = write && write_sel_q == SEL_SF_CTRL;
    assign enter = sf_uncorr_i != '0 || sf_bi_timeout_i != '0 ||
        (ctrl_write && (pwdata_i[SF_CTRL_BCAST_BIT] || pwdata_i[SF_CTRL_INIT_BIT]));
    assign leave = ctrl_write && !pwdata_i[SF_CTRL_BCAST_BIT] && init_done;

    always_comb begin
      broadcast_d = broadcast_q;
      if (enter) begin
        broadcast_d = 1'b1;
      end else if (leave) begin
        broadcast_d = 1'b0;
      end
    end

    // The slices lower their done flags a few cycles after the init pulse,
    // so init_done is held low until we have seen one of them low.
    assign init_done = !init_pending_q && sf_init_done_i == '1;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        broadcast_q       <= 1'b1;
        uncorr_seen_q     <= 1'b0;
        bi_timeout_seen_q <= 1'b0;
        init_q            <= 1'b0;
        init_pending_q    <= 1'b0;
      end else begin
        broadcast_q <= broadcast_d;
        init_q      <= ctrl_write && pwdata_i[SF_CTRL_INIT_BIT];
        if (sf_uncorr_i != '0) begin
          uncorr_seen_q <= 1'b1;
        end else if (ctrl_write) begin
          uncorr_seen_q <= 1'b0;
        end
        if (sf_bi_timeout_i != '0) begin
          bi_timeout_seen_q <= 1'b1;
        end else if (ctrl_write) begin
          bi_timeout_seen_q <= 1'b0;
        end
        if (ctrl_write && pwdata_i[SF_CTRL_INIT_BIT]) begin
          init_pending_q <= 1'b1;
        end else if (sf_init_done_i != '1) begin
          init_pending_q <= 1'b0;
        end
      end
    end

    assign sf_broadcast_o = broadcast_q;
    assign sf_init_o = init_q;

    always_comb begin
      agent_word = '0;
      for (int unsigned i = 0; i < NUM_AGENTS; i++) begin
        if (32'(agent_index) == i) begin
          agent_word[NODE_W-1:0]                 = agent_q[i].node;
          agent_word[AGENT_PORT_LSB+:PORT_W]     = agent_q[i].port;
          agent_word[AGENT_VALID_BIT]            = agent_q[i].valid;
        end
      end
    end

    always_comb begin
      sf_ctrl_word                    = '0;
      sf_ctrl_word[SF_CTRL_BCAST_BIT] = broadcast_q;
      sf_status_word                  = '0;
      sf_status_word[0]               = init_done;
      sf_status_word[1]               = broadcast_q;
      sf_status_word[2]               = uncorr_seen_q;
      sf_status_word[3]               = bi_timeout_seen_q;
    end

    `CSW_ASSERT(EventEntersBroadcast, sf_uncorr_i != '0 || sf_bi_timeout_i != '0 |=> broadcast_q)
    `CSW_ASSERT(LeaveOnlyAfterInit, $fell(broadcast_q) |-> $past(init_done && ctrl_write))
  end else begin : g_no_filter
    for (genvar i = 0; i < NUM_AGENTS; i++) begin : g_agent
      assign agent_o[i] = '0;
    end
    assign sf_broadcast_o = 1'b0;
    assign sf_init_o      = 1'b0;
    assign agent_word     = '0;
    assign sf_ctrl_word   = '0;
    assign sf_status_word = '0;

    logic unused_filter;
    assign unused_filter = ^{sf_init_done_i, sf_uncorr_i, sf_bi_timeout_i, write_agent_index_q};
  end

  // Read mux
  logic [DATA_W-1:0] route_word, rx_count_word, tx_count_word, cap_info_word, cap_hdr_word;
  logic [ERR_INDEX_SLOTS-1:0][ERR_COUNT_W-1:0] err_count;
  logic [CAP_HDR_WORDS-1:0][DATA_W-1:0] cap_hdr_words;

  // Padded to a power of two so that the index never passes the end
  always_comb begin
    err_count = '0;
    for (int unsigned t = 0; t < NUM_ERR_TYPES; t++) begin
      err_count[t] = err_count_i[t];
    end
  end

  assign route_word = DATA_W'(route_q[route_index]);
  assign rx_count_word = 32'(port_index) < NUM_PORTS ? rx_count_q[port_index] : '0;
  assign tx_count_word = 32'(port_index) < NUM_PORTS ? tx_count_q[port_index] : '0;
  assign cap_hdr_words = err_capture_hdr_i;
  assign cap_hdr_word = cap_hdr_words[cap_hdr_index];

  always_comb begin
    cap_info_word                = '0;
    cap_info_word[3:0]           = err_capture_type_i;
    cap_info_word[8:4]           = err_capture_port_i;
    cap_info_word[9]             = err_capture_tx_i;
    cap_info_word[11:10]         = err_capture_cls_i;
    cap_info_word[CAP_VALID_BIT] = err_capture_valid_i;
  end

  logic [DATA_W-1:0] rdata_d, rdata_q;
  logic slverr_q;

  always_comb begin
    case (sel)
      SEL_ID:           rdata_d = CSW_ID_VALUE;
      SEL_BUILD0:       rdata_d = BUILD0_VALUE;
      SEL_BUILD1:       rdata_d = BUILD1_VALUE;
      SEL_CLASS_WEIGHT: rdata_d = class_weight_q;
      SEL_AGE_LIMIT:    rdata_d = DATA_W'(age_limit_q);
      SEL_HEAD_TIMEOUT: rdata_d = DATA_W'(head_timeout_q);
      SEL_TRK_TIMEOUT:  rdata_d = DATA_W'(trk_timeout_q);
      SEL_CRD_TIMEOUT:  rdata_d = DATA_W'(crd_timeout_q);
      SEL_CRD_STALLED:  rdata_d = DATA_W'(crd_stalled_i);
      SEL_ERR_STATUS:   rdata_d = DATA_W'(err_status_i);
      SEL_ERR_IRQ_EN:   rdata_d = DATA_W'(irq_enable_q);
      SEL_ERR_CAP_INFO: rdata_d = cap_info_word;
      SEL_ERR_CAP_HDR:  rdata_d = cap_hdr_word;
      SEL_ERR_COUNT:    rdata_d = DATA_W'(err_count[err_index]);
      SEL_ROUTE:        rdata_d = route_word;
      SEL_PORT_RX:      rdata_d = rx_count_word;
      SEL_PORT_TX:      rdata_d = tx_count_word;
      SEL_AGENT:        rdata_d = agent_word;
      SEL_SF_CTRL:      rdata_d = sf_ctrl_word;
      SEL_SF_STATUS:    rdata_d = sf_status_word;
      SEL_FENCE:        rdata_d = DATA_W'(fence_q);
      SEL_FENCE_EMPTY:  rdata_d = DATA_W'(fence_empty_i & FENCE_MASK);
      default:          rdata_d = '0;
    endcase
  end

  // Read data and error are sampled in the setup cycle
  always_ff @(posedge clk_i) begin
    if (!rst_pin_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (setup_or_wait) begin
      rdata_q  <= pwrite_i ? '0 : rdata_d;
      slverr_q <= sel == SEL_NONE;
    end
  end

  assign prdata_o  = rdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = slverr_q && psel_i && penable_i;

  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i};

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS <= MAX_PORTS && NUM_AGENTS <= MAX_AGENTS)
  `CSW_ASSERT_INIT(FilterSizeFits, (SF_ENTRIES >> 10) < 1024)
  `CSW_ASSERT(PenableAfterSetup, access_phase && !$past(access_phase) |-> $past(setup_phase))
  `CSW_ASSERT(PenableOnlyWithPsel, penable_i |-> psel_i)
  `CSW_ASSERT(AddrStableInAccess, access_phase |-> $stable(paddr_i) && $stable(pwrite_i))
  `CSW_ASSERT(WdataStableInAccess, access_phase && pwrite_i |-> $stable(pwdata_i))
  `CSW_ASSERT(SetupHeldToAccess, setup_phase |=> access_phase)
  `CSW_ASSERT(AccessKnown, psel_i |-> !$isunknown({paddr_i, penable_i, pwrite_i}))
  `CSW_ASSERT(ReadDataKnown, access |-> !$isunknown({prdata_o, pslverr_o}))
  `CSW_ASSERT(ErrorIsUnmapped, access |-> pslverr_o == (sel == SEL_NONE))
  `CSW_ASSERT(WriteDecodeHeld, access |-> write_sel_q == sel)
  `CSW_ASSERT(ReadyOnceOutOfReset, $past(rst_ni) |-> pready_o)

endmodule
