// Coherence tracker of one slice
//
// Entries live in flops so that the read stage can compare a line with all
// of them at once. The check stage reduces the compare to the entries an
// operation can touch, and the decide stage allocates a free entry and writes
// back at most one changed entry per cycle. Each entry keeps its deadline,
// and entries that fall due are handed to the pipeline in the order they fell
// due.
`include "csw_assert.svh"

module csw_trk
  import csw_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 16,
    parameter int unsigned SET_W      = 11,
    parameter int unsigned ENTRIES    = TRK_ENTRIES,
    parameter int unsigned KEPT       = TRK_KEPT
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // Read stage search
    input  logic       [    LINE_W-1:0] srch_line_i,
    output logic       [ENTRIES-1:0] line_hit_o,
    output logic       [   SF_WAYS-1:0] lock_ways_o,
    // Check stage summaries and entry reads
    input  logic       [ENTRIES-1:0] line_hit_i,
    input  logic       [   AGENT_W-1:0] agent_i,
    output logic                        blk_valid_o,
    output logic       [ENTRIES-1:0] blk_gnt_o,
    output logic       [ TRK_IDX_W-1:0] blk_idx_o,
    output logic                        wait_valid_o,
    output logic       [ENTRIES-1:0] wait_gnt_o,
    output logic       [ TRK_IDX_W-1:0] wait_idx_o,
    input  logic       [ENTRIES-1:0] rd_sel_i,
    output logic                        rd_valid_o,
    output logic                        rd_expired_o,
    output logic       [ TRK_GEN_W-1:0] rd_gen_o,
    output trk_entry_t                  rd_entry_o,
    output trk_entry_t                  blk_entry_o,
    // Decide stage
    output logic                        free_any_o,
    output logic                        free_req_o,
    output logic       [ TRK_IDX_W-1:0] free_idx_o,
    output logic       [ TRK_GEN_W-1:0] free_gen_o,
    input  logic                        alloc_i,
    input  trk_entry_t                  alloc_entry_i,
    input  logic                        upd_i,
    input  logic       [ TRK_IDX_W-1:0] upd_idx_i,
    input  trk_entry_t                  upd_entry_i,
    input  logic       [ TRK_GEN_W-1:0] upd_gen_i,
    input  logic                        close_i,
    // Cold entry state, read in the check stage and written in decide
    input  logic                        cold_re_i,
    input  logic       [ TRK_IDX_W-1:0] cold_raddr_i,
    output trk_cold_t                   cold_rdata_o,
    input  logic                        cold_we_i,
    input  logic       [ TRK_IDX_W-1:0] cold_waddr_i,
    input  trk_cold_t                   cold_wdata_i,
    // Timeouts
    input  logic       [          15:0] timeout_i,
    input  logic                        tmo_enable_i,
    output logic                        tmo_valid_o,
    output logic       [ TRK_IDX_W-1:0] tmo_idx_o,
    output logic       [ TRK_GEN_W-1:0] tmo_gen_o,
    output logic       [    LINE_W-1:0] tmo_line_o,
    input  logic                        tmo_take_i
);

  localparam int unsigned REQ_LIMIT = ENTRIES - KEPT;
  localparam int unsigned CNT_W = $clog2(ENTRIES + 1);
  localparam int unsigned IDX_W = $clog2(ENTRIES);
  // Deadlines are kept in cycles, so an entry falls due exactly TRK_TIMEOUT
  // ticks after it opens
  localparam int unsigned TICK_LOG = $clog2(TICK_CYCLES);
  localparam int unsigned TICKS_W = 16 + TICK_LOG;

  // Entry state
  logic       [ENTRIES-1:0] valid_q;
  logic       [ENTRIES-1:0][TRK_GEN_W-1:0] gen_q;
  logic       [ENTRIES-1:0] expired_q;
  logic       [ENTRIES-1:0] timed_q;
  logic       [ENTRIES-1:0][TICKS_W-1:0] due_at_q;
  trk_entry_t [ENTRIES-1:0] entry_q;
  logic       [CNT_W-1:0] req_count_q;
  logic       [TICKS_W-1:0] now_q;

  // Read stage compare
  for (genvar e = 0; e < ENTRIES; e++) begin : g_search
    assign line_hit_o[e] = valid_q[e] && entry_q[e].line == srch_line_i;
  end

  // Ways of the set that entries lock
  always_comb begin
    lock_ways_o = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      if (valid_q[e] && entry_q[e].way_valid &&
          entry_q[e].line[SET_W-1:0] == srch_line_i[SET_W-1:0]) begin
        lock_ways_o[entry_q[e].way] = 1'b1;
      end
    end
  end

  // Check stage summaries
  logic [ENTRIES-1:0] blk_req;
  logic [ENTRIES-1:0] wait_req;
  logic [IDX_W-1:0] blk_idx;
  logic [IDX_W-1:0] wait_idx;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_summary
    assign blk_req[e] = line_hit_i[e] &&
        (entry_q[e].kind == TRK_REQ || (entry_q[e].kind == TRK_BI && entry_q[e].way_valid));
    assign wait_req[e] = line_hit_i[e] && entry_q[e].waiting[agent_i];
  end

  csw_prio_arb #(
      .N(ENTRIES)
  ) u_blk_pick (
      .req_i(blk_req),
      .gnt_o(blk_gnt_o),
      .idx_o(blk_idx),
      .any_o(blk_valid_o)
  );

  csw_prio_arb #(
      .N(ENTRIES)
  ) u_wait_pick (
      .req_i(wait_req),
      .gnt_o(wait_gnt_o),
      .idx_o(wait_idx),
      .any_o(wait_valid_o)
  );

  assign blk_idx_o  = TRK_IDX_W'(blk_idx);
  assign wait_idx_o = TRK_IDX_W'(wait_idx);

  // Entry reads, AND-OR muxes over one-hot selects. An empty select reads
  // as an invalid entry.
  always_comb begin
    rd_valid_o   = 1'b0;
    rd_expired_o = 1'b0;
    rd_gen_o     = '0;
    rd_entry_o   = '0;
    blk_entry_o  = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      rd_valid_o   = rd_valid_o | (rd_sel_i[e] & valid_q[e]);
      rd_expired_o = rd_expired_o | (rd_sel_i[e] & expired_q[e]);
      rd_gen_o     = rd_gen_o | (rd_sel_i[e] ? gen_q[e] : '0);
      rd_entry_o   = rd_entry_o | (rd_sel_i[e] ? entry_q[e] : '0);
      blk_entry_o  = blk_entry_o | (blk_gnt_o[e] ? entry_q[e] : '0);
    end
  end

  // Free entry, REQ entries limited so that SNP and BI always find one
  logic free_found;
  logic [ENTRIES-1:0] free_gnt;
  logic [IDX_W-1:0] free_idx;

  csw_prio_arb #(
      .N(ENTRIES)
  ) u_free_pick (
      .req_i(~valid_q),
      .gnt_o(free_gnt),
      .idx_o(free_idx),
      .any_o(free_found)
  );

  always_comb begin
    free_gen_o = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      free_gen_o = free_gen_o | (free_gnt[e] ? gen_q[e] : '0);
    end
  end
  assign free_idx_o = TRK_IDX_W'(free_idx);
  assign free_any_o = free_found;
  assign free_req_o = free_found && req_count_q < CNT_W'(REQ_LIMIT);

  // Expiry. Every entry compares its deadline with the cycle count, so an
  // entry is marked in the cycle it falls due. Entries that fell due enter a
  // queue in that order, one per cycle, and the queue hands them to the
  // pipeline oldest first. With TRK_TIMEOUT unchanged at most one entry falls
  // due per cycle, because at most one opens per cycle.
  logic [ENTRIES-1:0] due_now;
  logic [ENTRIES-1:0] due_q;
  logic [ENTRIES-1:0] queued_q;
  logic [ENTRIES-1:0] push_cand;
  logic [ENTRIES-1:0] push_gnt;
  logic [IDX_W-1:0] push_idx;
  logic push_any;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_due
    assign due_now[e]   = valid_q[e] && timed_q[e] && !expired_q[e] && due_at_q[e] == now_q;
    assign push_cand[e] = valid_q[e] && !queued_q[e] && (due_q[e] || due_now[e]);
  end

  csw_prio_arb #(
      .N(ENTRIES)
  ) u_push_pick (
      .req_i(push_cand),
      .gnt_o(push_gnt),
      .idx_o(push_idx),
      .any_o(push_any)
  );

  // Every index is queued at most once, so the queue never overflows
  logic expiry_push_ready;
  logic expiry_valid;
  logic [IDX_W-1:0] expiry_idx;
  logic [$clog2(ENTRIES+1)-1:0] expiry_count;
  logic tmo_fire;

  csw_fifo #(
      .DEPTH(ENTRIES),
      .WIDTH(IDX_W)
  ) u_expiry_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(push_any),
      .ready_o(expiry_push_ready),
      .data_i (push_idx),
      .valid_o(expiry_valid),
      .ready_i(tmo_fire),
      .data_o (expiry_idx),
      .count_o(expiry_count)
  );

  // Hand-on register. The head is dropped if its entry closed after it was
  // queued, which an entry still marked expired rules out.
  logic tmo_valid_q;
  logic [IDX_W-1:0] tmo_idx_q;
  logic [LINE_W-1:0] tmo_line_q;
  logic [TRK_GEN_W-1:0] tmo_gen_q;
  logic head_live;
  logic [LINE_W-1:0] head_line;
  logic [TRK_GEN_W-1:0] head_gen;

  assign tmo_fire = expiry_valid && tmo_enable_i && (!tmo_valid_q || tmo_take_i);

  logic [ENTRIES-1:0] head_sel;

  always_comb begin
    head_live = 1'b0;
    head_line = '0;
    head_gen  = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      head_sel[e] = expiry_idx == IDX_W'(e);
      head_live   = head_live | (head_sel[e] & valid_q[e] & expired_q[e]);
      head_line   = head_line | (head_sel[e] ? entry_q[e].line : '0);
      head_gen    = head_gen | (head_sel[e] ? gen_q[e] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q       <= '0;
      tmo_valid_q <= 1'b0;
      tmo_idx_q   <= '0;
      tmo_line_q  <= '0;
      tmo_gen_q   <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (tmo_fire) begin
        tmo_valid_q <= head_live;
        tmo_idx_q   <= expiry_idx;
        tmo_line_q  <= head_line;
        tmo_gen_q   <= head_gen;
      end else if (tmo_take_i) begin
        tmo_valid_q <= 1'b0;
      end
    end
  end

  assign tmo_valid_o = tmo_valid_q;
  assign tmo_idx_o   = TRK_IDX_W'(tmo_idx_q);
  assign tmo_line_o  = tmo_line_q;
  assign tmo_gen_o   = tmo_gen_q;

  // Entry changes
  logic req_inc;
  logic req_dec;

  assign req_inc = alloc_i && alloc_entry_i.kind == TRK_REQ;
  assign req_dec = upd_i && close_i && upd_entry_i.kind == TRK_REQ;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      gen_q       <= '0;
      expired_q   <= '0;
      timed_q     <= '0;
      due_q       <= '0;
      queued_q    <= '0;
      req_count_q <= '0;
    end else begin
      // An entry is marked expired when it is queued, and stays so until it
      // opens again
      due_q <= (due_q | due_now) & ~push_gnt;
      if (push_any) begin
        expired_q[push_idx] <= 1'b1;
        queued_q[push_idx]  <= 1'b1;
      end
      if (tmo_fire) begin
        queued_q[expiry_idx] <= 1'b0;
      end
      if (alloc_i) begin
        valid_q[free_idx_o]   <= 1'b1;
        expired_q[free_idx_o] <= 1'b0;
        timed_q[free_idx_o]   <= timeout_i != '0;
        due_q[free_idx_o]     <= 1'b0;
      end
      if (upd_i && close_i) begin
        valid_q[upd_idx_i] <= 1'b0;
        gen_q[upd_idx_i]   <= upd_gen_i + 1'b1;
        due_q[upd_idx_i]   <= 1'b0;
      end
      if (req_inc && !req_dec) begin
        req_count_q <= req_count_q + 1'b1;
      end else if (req_dec && !req_inc) begin
        req_count_q <= req_count_q - 1'b1;
      end
    end
  end

  // Entry fields are only read while valid, so they need no reset
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      entry_q[free_idx_o] <= alloc_entry_i;
      due_at_q[free_idx_o] <= now_q + {timeout_i, TICK_LOG'(0)};
    end
    if (upd_i) begin
      entry_q[upd_idx_i] <= upd_entry_i;
    end
  end

  // The pickers' one-hot grants are not needed, only their indexes
  logic unused_grants;
  assign unused_grants = ^{free_gnt};

  // Cold state. A read and a write of one entry in the same cycle belong to
  // operations of different sets, and the reader then drops the entry on its
  // line check, so the old data it gets is never used. The array is as deep as
  // the entry index reaches, because the read address comes from pipeline
  // registers that a random start leaves at any value until the first reset
  // edge; the macros round the depth up to this anyway.
  csw_ram_1r1w #(
      .DEPTH          (1 << IDX_W),
      .WIDTH          ($bits(trk_cold_t)),
      .CHECK_COLLISION(1'b0)
  ) u_cold (
      .clk_i  (clk_i),
      .we_i   (cold_we_i),
      .waddr_i(cold_waddr_i[IDX_W-1:0]),
      .wdata_i(cold_wdata_i),
      .re_i   (cold_re_i),
      .raddr_i(cold_raddr_i[IDX_W-1:0]),
      .rdata_o(cold_rdata_o)
  );

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_AGENTS <= MAX_AGENTS && ENTRIES >= 2 &&
                   ENTRIES <= 2 ** TRK_IDX_W && KEPT < ENTRIES)
  `CSW_ASSERT(ExpiryRoom, push_any |-> expiry_push_ready)
  `CSW_ASSERT(ExpiryQueuedOnce, push_any |-> !queued_q[push_idx])
  `CSW_ASSERT(ExpiryCount, 32'(expiry_count) == $countones(queued_q))
  `CSW_ASSERT(TmoTakeValid, tmo_take_i |-> tmo_valid_q)
  `CSW_ASSERT(AllocFree, alloc_i |-> free_any_o)
  `CSW_ASSERT(AllocReqLimit, alloc_i && alloc_entry_i.kind == TRK_REQ |-> free_req_o)
  `CSW_ASSERT(UpdValid, upd_i |-> valid_q[upd_idx_i])
  `CSW_ASSERT(UpdGen, upd_i |-> gen_q[upd_idx_i] == upd_gen_i)
  `CSW_ASSERT(AllocNotUpd, alloc_i && upd_i |-> free_idx_o != upd_idx_i)
  `CSW_ASSERT(ReqCountInRange, req_count_q <= CNT_W'(REQ_LIMIT))

endmodule
