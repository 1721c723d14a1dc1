// Error containment log: sticky status, per-type counters and first-error capture
//
// Every source may report one event per cycle. We register the events in a
// first stage as a per-type count and the lowest-numbered reporting source,
// and update status, counters and capture from that stage in the next cycle.
// The capture only loads when it is empty, and irq_o is registered.
`include "csw_assert.svh"

module csw_err
  import csw_pkg::*;
#(
    parameter int unsigned NUM_SRC = 68,
    parameter int unsigned NUM_RX  = 32
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // Reset of the irq_o register, asserted and released at clock edges
    input  logic                         rst_pin_ni,
    input  err_evt_t                     err_i          [      NUM_SRC],
    input  logic     [NUM_ERR_TYPES-1:0] status_clear_i,
    input  logic     [NUM_ERR_TYPES-1:0] count_clear_i,
    input  logic                         capture_clear_i,
    input  logic     [NUM_ERR_TYPES-1:0] irq_enable_i,
    output logic     [NUM_ERR_TYPES-1:0] status_o,
    output logic     [             15:0] count_o        [NUM_ERR_TYPES],
    output logic                         capture_valid_o,
    output err_e                         capture_type_o,
    output logic     [       PORT_W-1:0] capture_port_o,
    output logic                         capture_tx_o,
    output cls_e                         capture_cls_o,
    output hdr_t                         capture_hdr_o,
    output logic                         irq_o
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned INC_W = $clog2(NUM_SRC + 1);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  // Stage 1: events per type, counted by an adder tree
  localparam int unsigned TREE_LEVELS = $clog2(NUM_SRC);
  localparam int unsigned TREE_LEAVES = 2 ** TREE_LEVELS;

  function automatic logic [INC_W-1:0] count_ones(logic [TREE_LEAVES-1:0] bits);
    logic [TREE_LEAVES-1:0][INC_W-1:0] node;
    for (int unsigned i = 0; i < TREE_LEAVES; i++) begin
      node[i] = INC_W'(bits[i]);
    end
    for (int unsigned level = 0; level < TREE_LEVELS; level++) begin
      for (int unsigned i = 0; i < (TREE_LEAVES >> (level + 1)); i++) begin
        node[i] = node[2*i] + node[2*i+1];
      end
    end
    return node[0];
  endfunction

  logic [NUM_ERR_TYPES-1:0][TREE_LEAVES-1:0] type_hit;
  logic [NUM_ERR_TYPES-1:0][INC_W-1:0] inc_d, inc_q;

  always_comb begin
    type_hit = '0;
    for (int unsigned t = 0; t < NUM_ERR_TYPES; t++) begin
      for (int unsigned s = 0; s < NUM_SRC; s++) begin
        type_hit[t][s] = err_i[s].valid && err_i[s].etype == err_e'(t);
      end
      inc_d[t] = count_ones(type_hit[t]);
    end
  end

  // Stage 1: lowest reporting source
  logic [NUM_SRC-1:0] src_valid, src_first;
  logic src_any;
  logic [$clog2(NUM_SRC)-1:0] src_first_idx;
  err_evt_t first_evt;
  logic first_tx;

  always_comb begin
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      src_valid[s] = err_i[s].valid;
    end
  end

  csw_prio_arb #(
      .N(NUM_SRC)
  ) u_first (
      .req_i(src_valid),
      .gnt_o(src_first),
      .idx_o(src_first_idx),
      .any_o(src_any)
  );

  always_comb begin
    first_evt = '0;
    first_tx  = 1'b0;
    for (int unsigned s = 0; s < NUM_SRC; s++) begin
      first_evt |= src_first[s] ? err_i[s] : err_evt_t'('0);
      first_tx |= src_first[s] && s >= NUM_RX;
    end
  end

  logic unused_first_idx;
  assign unused_first_idx = ^src_first_idx;

  logic stage_valid_q;
  err_e stage_type_q;
  logic [PORT_W-1:0] stage_port_q;
  hdr_t stage_hdr_q;
  logic stage_tx_q;
  cls_e stage_cls_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inc_q         <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      inc_q         <= inc_d;
      stage_valid_q <= src_any;
    end
  end

  // Header and port need no reset because stage_valid_q qualifies them
  always_ff @(posedge clk_i) begin
    if (src_any) begin
      stage_type_q <= first_evt.etype;
      stage_port_q <= first_evt.port;
      stage_hdr_q  <= first_evt.hdr;
      stage_tx_q   <= first_tx;
      stage_cls_q  <= first_evt.cls;
    end
  end

  // Stage 2: sticky status, set wins over a clearing write
  logic [NUM_ERR_TYPES-1:0] type_seen;
  logic [NUM_ERR_TYPES-1:0] status_d, status_q;
  logic irq_q;

  always_comb begin
    for (int unsigned t = 0; t < NUM_ERR_TYPES; t++) begin
      type_seen[t] = inc_q[t] != '0;
    end
  end

  logic [NUM_ERR_TYPES-1:0] status_kept;

  assign status_kept = status_q & ~status_clear_i;
  assign status_d    = status_kept | type_seen;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  // Pin register, cleared synchronously so that irq_o changes only at clock
  // edges, also when the reset falls between them
  always_ff @(posedge clk_i) begin
    if (!rst_pin_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status_d & irq_enable_i);
    end
  end

  // Stage 2: saturating counters, a clear wins over an event
  logic [NUM_ERR_TYPES-1:0][COUNT_W-1:0] count_q;

  for (genvar t = 0; t < NUM_ERR_TYPES; t++) begin : g_count
    logic [  COUNT_W:0] sum;
    logic [COUNT_W-1:0] count_d;

    assign sum = {1'b0, count_q[t]} + (COUNT_W + 1)'(inc_q[t]);
    assign count_d = count_clear_i[t] ? '0 : sum[COUNT_W] ? COUNT_MAX : sum[COUNT_W-1:0];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[t] <= '0;
      end else begin
        count_q[t] <= count_d;
      end
    end

    assign count_o[t] = count_q[t];

    `CSW_ASSERT(CountNoWrap, !count_clear_i[t] |-> count_d >= count_q[t])
    `CSW_ASSERT(CountSaturates,
                !count_clear_i[t] && count_q[t] == COUNT_MAX |-> count_d == COUNT_MAX)
  end

  // Stage 2: first-error capture, loaded only while empty and zeroed when emptied
  logic capture_load;
  logic capture_valid_q;
  err_e capture_type_q;
  logic [PORT_W-1:0] capture_port_q;
  logic capture_tx_q;
  cls_e capture_cls_q;
  hdr_t capture_hdr_q;

  assign capture_load = stage_valid_q && !capture_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_valid_q <= 1'b0;
      capture_type_q  <= ERR_UNROUTABLE;
      capture_port_q  <= '0;
      capture_tx_q    <= 1'b0;
      capture_cls_q   <= CLS_REQ;
      capture_hdr_q   <= '0;
    end else if (capture_load) begin
      capture_valid_q <= 1'b1;
      capture_type_q  <= stage_type_q;
      capture_port_q  <= stage_port_q;
      capture_tx_q    <= stage_tx_q;
      capture_cls_q   <= stage_cls_q;
      capture_hdr_q   <= stage_hdr_q;
    end else if (capture_clear_i) begin
      capture_valid_q <= 1'b0;
      capture_type_q  <= ERR_UNROUTABLE;
      capture_port_q  <= '0;
      capture_tx_q    <= 1'b0;
      capture_cls_q   <= CLS_REQ;
      capture_hdr_q   <= '0;
    end
  end

  assign status_o        = status_q;
  assign capture_valid_o = capture_valid_q;
  assign capture_type_o  = capture_type_q;
  assign capture_port_o  = capture_port_q;
  assign capture_tx_o    = capture_tx_q;
  assign capture_cls_o   = capture_cls_q;
  assign capture_hdr_o   = capture_hdr_q;
  assign irq_o           = irq_q;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_RX <= NUM_SRC && NUM_SRC > 0)
  `CSW_ASSERT_INIT(IncFitsCount, INC_W < COUNT_W)

  for (genvar s = 0; s < NUM_SRC; s++) begin : g_src_check
    `CSW_ASSERT(EventKnown, !$isunknown(err_i[s].valid))
    `CSW_ASSERT(EventTypeInRange, err_i[s].valid |-> 32'(err_i[s].etype) < NUM_ERR_TYPES)
  end

  `CSW_ASSERT(CaptureOnlyWhenEmpty,
              capture_valid_q && !capture_clear_i |=> capture_valid_q && $stable(capture_type_q)
              && $stable(capture_hdr_q))
  `CSW_ASSERT(CaptureTakesFirst, capture_load |=> capture_valid_q)
  `CSW_ASSERT(StatusSticky, (status_q & $past(status_kept)) == $past(status_kept))
  `CSW_ASSERT(StatusSetByEvent, (status_q & $past(type_seen)) == $past(type_seen))
  `CSW_ASSERT(IrqFollowsStatus, irq_o == $past(|(status_d & irq_enable_i)))

endmodule
