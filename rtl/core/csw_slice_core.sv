// Coherence slice core: filter pipeline and coherence tracker of one bank
//
// Operations from the ports and the core's own timeout work enter a
// five-stage pipeline: arbitrate, read (row and tracker compare), check
// (SECDED, tags, victim, tracker summaries), decide and write. An operation
// waits in arbitrate while its set is in the pipeline, so each decide sees
// the row and the entries of its line as the atomic rules would. Releases
// and generated responses leave through queues whose room is reserved when
// the operation is started, so nothing after arbitrate ever stalls.
`include "csw_assert.svh"

module csw_slice_core
  import csw_pkg::*;
#(
    parameter int unsigned SLICE      = 0,
    parameter int unsigned FLIT_W     = 512,
    parameter int unsigned SF_ENTRIES = 131072,
    parameter int unsigned NUM_AGENTS = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Operations
    input  coh_op_t                           upd_op_i,
    output logic                              upd_ready_o,
    input  coh_op_t                           snp_op_i,
    output logic                              snp_ready_o,
    input  coh_op_t                           lkp_op_i,
    output logic                              lkp_ready_o,
    // Configuration and status
    input  agent_cfg_t    [MAX_AGENTS-1:0]    agent_cfg_i,
    input  logic                              sf_bcast_i,
    input  logic                              sf_init_i,
    output logic                              sf_init_done_o,
    output logic                              sf_uncorr_o,
    output logic                              sf_bi_timeout_o,
    input  logic          [            15:0]  trk_timeout_i,
    output err_evt_t                          err_evt_o,
    // Releases
    output slice_rel_t                        rel_o,
    input  logic                              rel_ready_i,
    // Multicast engine
    output mc_load_t                          mc_load_o,
    output mc_cancel_t                        mc_cancel_o,
    // Generated responses
    output gen_msg_t                          gen_o,
    input  logic                              gen_ready_i
);

  localparam int unsigned SETS = SF_ENTRIES / NUM_SLICES / SF_WAYS;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned TAG_W = ADDR_W - SLICE_W - SET_W;
  localparam int unsigned WAY_W = 1 + TAG_W + NUM_AGENTS + SF_RANK_W;
  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TMO_EVT_DEPTH = 8;
  // Stages 2 to 5 and the write buffer rows of the two sub-banks
  localparam int unsigned WBUF_ROWS = 4;
  localparam int unsigned NUM_WBUF = 2 * WBUF_ROWS;
  localparam int unsigned NUM_BUSY = SLICE_BUSY_STAGES + NUM_WBUF;

  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [NUM_AGENTS-1:0] sharers;
    logic [SF_RANK_W-1:0]  rank;
  } way_t;

  function automatic logic [SET_W-1:0] set_of(logic [ADDR_W-1:0] addr);
    logic unused_bits;
    unused_bits = ^{addr[ADDR_W-1:SLICE_W+SET_W], addr[SLICE_W-1:0]};
    return addr[SLICE_W+:SET_W];
  endfunction

  // Configured agents
  logic [NUM_AGENTS-1:0] configured;

  always_comb begin
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      configured[a] = agent_cfg_i[a].valid;
    end
  end

  // ------------------------------------------------------------------
  // Pipeline registers and stage signals

  slice_op_t s2_q, s3_q, s4_q;
  logic s5_valid_q;
  logic s5_write_q;
  logic [SET_W-1:0] s5_set_q;
  way_t [SF_WAYS-1:0] s5_ways_q;

  logic s2_stall;
  logic s2_read;
  logic pipe_empty;
  logic rd_block;
  logic [NUM_WBUF-1:0] wbuf_valid;
  logic [NUM_WBUF-1:0][SET_W-1:0] wbuf_set;

  assign pipe_empty = !s2_q.valid && !s3_q.valid && !s4_q.valid && !s5_valid_q &&
      wbuf_valid == '0;

  // Filter bank
  logic sweep_start;
  logic sweep_busy;
  logic init_wait_q;
  logic [SF_WAYS-1:0][WAY_W-1:0] rd_ways;
  logic [SF_WAYS-1:0] rd_corr;
  logic [SF_WAYS-1:0] rd_uncorr;

  // A sweep waits for the pipeline to drain, and nothing starts meanwhile
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_wait_q <= 1'b0;
    end else if (sf_init_i) begin
      init_wait_q <= 1'b1;
    end else if (sweep_start) begin
      init_wait_q <= 1'b0;
    end
  end

  assign sweep_start    = init_wait_q && pipe_empty;
  assign sf_init_done_o = !sweep_busy && !init_wait_q;

  csw_sf_bank #(
      .SF_ENTRIES(SF_ENTRIES),
      .NUM_AGENTS(NUM_AGENTS),
      .BUF_ROWS  (WBUF_ROWS)
  ) u_bank (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .sweep_i     (sweep_start),
      .sweep_busy_o(sweep_busy),
      .rd_i        (s2_read),
      .rd_set_i    (set_of(s2_q.hdr.addr)),
      .rd_ways_o   (rd_ways),
      .rd_corr_o   (rd_corr),
      .rd_uncorr_o (rd_uncorr),
      .rd_block_o  (rd_block),
      .wr_i        (s5_valid_q && s5_write_q),
      .wr_set_i    (s5_set_q),
      .wr_ways_i   (s5_ways_q),
      .buf_valid_o (wbuf_valid),
      .buf_set_o   (wbuf_set)
  );

  // ------------------------------------------------------------------
  // Tracker and pending table

  logic [TRK_ENTRIES-1:0] line_hit;
  logic [SF_WAYS-1:0] lock_ways;
  logic blk_valid, wait_valid;
  logic [TRK_ENTRIES-1:0] blk_gnt, wait_gnt;
  logic [TRK_IDX_W-1:0] blk_idx, wait_idx;
  logic [TRK_ENTRIES-1:0] tgt_sel;
  logic [TRK_IDX_W-1:0] tgt_idx;
  logic tgt_valid;
  logic tgt_expired;
  logic [TRK_GEN_W-1:0] tgt_gen;
  trk_entry_t tgt_entry;
  trk_entry_t blk_entry;
  logic free_any, free_req;
  logic [TRK_IDX_W-1:0] free_idx;
  logic [TRK_GEN_W-1:0] free_gen;
  logic trk_alloc, trk_upd, trk_close;
  trk_entry_t alloc_entry, upd_entry;
  trk_cold_t alloc_cold, upd_cold;
  trk_cold_t s4_tgt_cold;
  logic tmo_enable;
  logic tmo_valid;
  logic [TRK_IDX_W-1:0] tmo_idx;
  logic [TRK_GEN_W-1:0] tmo_gen;
  logic [LINE_W-1:0] tmo_line;
  logic tmo_take;

  logic [TRK_IDX_W-1:0] s4_tgt_idx_q;
  logic [TRK_GEN_W-1:0] s4_tgt_gen_q;

  // Stage 3 registers the tracker search of stage 2
  logic [TRK_ENTRIES-1:0] s3_line_hit_q;
  logic [SF_WAYS-1:0] s3_lock_q;
  logic s3_agent_ok_q;
  logic [AGENT_W-1:0] s3_agent_q;
  logic s3_read_q;

  csw_trk #(
      .NUM_AGENTS(NUM_AGENTS),
      .SET_W     (SET_W)
  ) u_trk (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .srch_line_i  (s2_q.hdr.addr[ADDR_W-1:SLICE_W]),
      .line_hit_o   (line_hit),
      .lock_ways_o  (lock_ways),
      .line_hit_i   (s3_line_hit_q),
      .agent_i      (s3_agent_q),
      .blk_valid_o  (blk_valid),
      .blk_gnt_o    (blk_gnt),
      .blk_idx_o    (blk_idx),
      .wait_valid_o (wait_valid),
      .wait_gnt_o   (wait_gnt),
      .wait_idx_o   (wait_idx),
      .rd_sel_i     (tgt_sel),
      .rd_valid_o   (tgt_valid),
      .rd_expired_o (tgt_expired),
      .rd_gen_o     (tgt_gen),
      .rd_entry_o   (tgt_entry),
      .blk_entry_o  (blk_entry),
      .free_any_o   (free_any),
      .free_req_o   (free_req),
      .free_idx_o   (free_idx),
      .free_gen_o   (free_gen),
      .alloc_i      (trk_alloc),
      .alloc_entry_i(alloc_entry),
      .upd_i        (trk_upd),
      .upd_idx_i    (s4_tgt_idx_q),
      .upd_entry_i  (upd_entry),
      .upd_gen_i    (s4_tgt_gen_q),
      .close_i      (trk_close),
      .cold_re_i    (s3_q.valid),
      .cold_raddr_i (tgt_idx),
      .cold_rdata_o (s4_tgt_cold),
      .cold_we_i    (trk_alloc || trk_upd),
      .cold_waddr_i (trk_alloc ? free_idx : s4_tgt_idx_q),
      .cold_wdata_i (trk_alloc ? alloc_cold : upd_cold),
      .timeout_i    (trk_timeout_i),
      .tmo_enable_i (tmo_enable),
      .tmo_valid_o  (tmo_valid),
      .tmo_idx_o    (tmo_idx),
      .tmo_gen_o    (tmo_gen),
      .tmo_line_o   (tmo_line),
      .tmo_take_i   (tmo_take)
  );

  logic pend_park, pend_park_any, pend_done, pend_wake, pend_wake_any;
  logic [TRK_IDX_W-1:0] pend_wait;
  slice_op_t retry_op;
  logic retry_take;

  csw_trk_pend u_pend (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .park_i      (pend_park),
      .park_op_i   (s4_q),
      .park_any_i  (pend_park_any),
      .park_wait_i (pend_wait),
      .done_i      (pend_done),
      .done_idx_i  (s4_q.pend_idx),
      .wake_i      (pend_wake),
      .wake_idx_i  (s4_tgt_idx_q),
      .wake_any_i  (pend_wake_any),
      .retry_op_o  (retry_op),
      .retry_take_i(retry_take)
  );

  // ------------------------------------------------------------------
  // Timeout events

  mc_cancel_t dec_cancel;
  err_evt_t tmo_evt;
  err_evt_t tmo_evt_head;
  err_evt_t ecc_evt;
  logic tmo_evt_valid;
  logic tmo_evt_fifo_ready;
  logic [$clog2(TMO_EVT_DEPTH+1)-1:0] tmo_evt_count;

  assign tmo_enable  = sf_init_done_o;

  // Timeout events wait behind array errors in a small queue, whose room is
  // reserved like that of the output queues
  csw_fifo #(
      .DEPTH(TMO_EVT_DEPTH),
      .WIDTH($bits(err_evt_t))
  ) u_tmo_evt_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(tmo_evt.valid),
      .ready_o(tmo_evt_fifo_ready),
      .data_i (tmo_evt),
      .valid_o(tmo_evt_valid),
      .ready_i(!ecc_evt.valid),
      .data_o (tmo_evt_head),
      .count_o(tmo_evt_count)
  );

  always_comb begin
    if (ecc_evt.valid) begin
      err_evt_o = ecc_evt;
    end else if (tmo_evt_valid) begin
      err_evt_o       = tmo_evt_head;
      err_evt_o.valid = 1'b1;
    end else begin
      err_evt_o = '0;
    end
  end

  // ------------------------------------------------------------------
  // Stage 1, arbitrate

  slice_op_t tmo_op;
  slice_op_t cand_pick;
  logic accept;
  logic [QCNT_W-1:0] rel_count, gen_count;
  logic rel_valid, gen_valid;
  logic back_rel, back_gen, back_tmo, back_pend, back_lkp;
  logic pop_rel, pop_gen, pop_tmo;
  logic [NUM_BUSY-1:0] busy;
  logic [NUM_BUSY-1:0][SET_W-1:0] busy_set;

  always_comb begin
    tmo_op           = '0;
    tmo_op.valid     = tmo_valid;
    tmo_op.kind      = SOP_TIMEOUT;
    tmo_op.hdr.addr  = {tmo_line, SLICE_W'(SLICE)};
    tmo_op.entry     = tmo_idx;
    tmo_op.entry_gen = tmo_gen;
  end

  assign busy     = {wbuf_valid, s5_valid_q, s4_q.valid, s3_q.valid, s2_q.valid};
  assign busy_set = {wbuf_set, s5_set_q, set_of(s4_q.hdr.addr), set_of(s3_q.hdr.addr),
                     set_of(s2_q.hdr.addr)};

  csw_slice_arb #(
      .SET_W        (SET_W),
      .NUM_BUSY     (NUM_BUSY),
      .QUEUE_DEPTH  (QUEUE_DEPTH),
      .TMO_EVT_DEPTH(TMO_EVT_DEPTH)
  ) u_arb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .tmo_op_i    (tmo_op),
      .upd_op_i    (upd_op_i),
      .retry_op_i  (retry_op),
      .snp_op_i    (snp_op_i),
      .lkp_op_i    (lkp_op_i),
      .enable_i    (sf_init_done_o && !init_wait_q && !s2_stall),
      .busy_i      (busy),
      .busy_set_i  (busy_set),
      .back_rel_i  (back_rel),
      .back_gen_i  (back_gen),
      .back_tmo_i  (back_tmo),
      .back_pend_i (back_pend),
      .back_lkp_i  (back_lkp),
      .pop_rel_i   (pop_rel),
      .pop_gen_i   (pop_gen),
      .pop_tmo_i   (pop_tmo),
      .accept_o    (accept),
      .pick_o      (cand_pick),
      .tmo_take_o  (tmo_take),
      .upd_ready_o (upd_ready_o),
      .snp_ready_o (snp_ready_o),
      .lkp_ready_o (lkp_ready_o),
      .retry_take_o(retry_take)
  );

  // ------------------------------------------------------------------
  // Stage 2, read

  // A Complete works on the tracker alone and leaves the sub-bank to the
  // write buffers. A read waits only while its sub-bank must empty its buffer.
  assign s2_stall = s2_q.valid && s2_q.kind != SOP_COMPLETE && rd_block;
  assign s2_read  = s2_q.valid && s2_q.kind != SOP_COMPLETE && !rd_block;

  // Agent of the operation
  logic [NODE_W-1:0] s2_node;
  logic [MAX_AGENTS-1:0] s2_node_match;
  logic [$clog2(MAX_AGENTS)-1:0] s2_agent;
  logic s2_agent_ok;
  logic [MAX_AGENTS-1:0] agent_gnt;

  always_comb begin
    unique case (s2_q.kind)
      SOP_SNOOP:                      s2_node = s2_q.hdr.orig_id;
      SOP_COMPLETE, SOP_EVICT_DONE:   s2_node = s2_q.hdr.dst_id;
      default:                        s2_node = s2_q.hdr.src_id;
    endcase
    for (int unsigned a = 0; a < MAX_AGENTS; a++) begin
      s2_node_match[a] = a < NUM_AGENTS && agent_cfg_i[a].valid &&
          agent_cfg_i[a].node == s2_node;
    end
  end

  csw_prio_arb #(
      .N(MAX_AGENTS)
  ) u_agent_pick (
      .req_i(s2_node_match),
      .gnt_o(agent_gnt),
      .idx_o(s2_agent),
      .any_o(s2_agent_ok)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q <= '0;
    end else if (accept) begin
      s2_q <= cand_pick;
    end else if (!s2_stall) begin
      s2_q.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q          <= '0;
      s3_agent_ok_q <= 1'b0;
      s3_agent_q    <= '0;
      s3_read_q     <= 1'b0;
    end else begin
      s3_q          <= s2_q;
      s3_q.valid    <= s2_q.valid && !s2_stall;
      s3_agent_ok_q <= s2_agent_ok;
      s3_agent_q    <= AGENT_W'(s2_agent);
      s3_read_q     <= s2_read;
    end
  end

  // Hit vectors are only read while their operation is valid
  always_ff @(posedge clk_i) begin
    s3_line_hit_q <= line_hit;
    s3_lock_q     <= lock_ways;
  end

  // ------------------------------------------------------------------
  // Stage 3, check

  logic [SF_WAYS-1:0][WAY_W-1:0] s3_ways;
  logic s3_hit;
  logic [SF_WAY_W-1:0] s3_hit_way;
  logic s3_victim_ok;
  logic [SF_WAY_W-1:0] s3_victim_way;
  logic [TAG_W-1:0] s3_tag;
  logic s3_tgt_found;

  assign s3_tag = s3_q.hdr.addr[ADDR_W-1-:TAG_W];

  csw_sf_check #(
      .NUM_AGENTS(NUM_AGENTS),
      .TAG_W     (TAG_W)
  ) u_check (
      .ways_i      (rd_ways),
      .uncorr_i    (rd_uncorr),
      .lock_i      (s3_lock_q),
      .tag_i       (s3_tag),
      .ways_o      (s3_ways),
      .hit_o       (s3_hit),
      .hit_way_o   (s3_hit_way),
      .victim_ok_o (s3_victim_ok),
      .victim_way_o(s3_victim_way)
  );

  // Entry the operation works on, selected one-hot so that the entry read
  // needs no index decode after the pickers
  logic [TRK_ENTRIES-1:0] tag_sel;
  logic [TRK_ENTRIES-1:0] entry_sel;

  always_comb begin
    for (int unsigned e = 0; e < TRK_ENTRIES; e++) begin
      tag_sel[e]   = s3_q.hdr.agent_mask[TRK_IDX_W-1:0] == TRK_IDX_W'(e);
      entry_sel[e] = s3_q.entry == TRK_IDX_W'(e);
    end
  end

  always_comb begin
    tgt_sel      = blk_gnt;
    tgt_idx      = blk_idx;
    s3_tgt_found = blk_valid;
    unique case (s3_q.kind)
      SOP_LOOKUP: begin
        tgt_sel      = blk_valid ? blk_gnt : wait_gnt;
        tgt_idx      = blk_valid ? blk_idx : wait_idx;
        s3_tgt_found = blk_valid || wait_valid;
      end
      SOP_COUNT, SOP_BI_RSP: begin
        tgt_sel      = tag_sel;
        tgt_idx      = s3_q.hdr.agent_mask[TRK_IDX_W-1:0];
        s3_tgt_found = tgt_valid;
      end
      SOP_TIMEOUT: begin
        tgt_sel      = entry_sel;
        tgt_idx      = s3_q.entry;
        s3_tgt_found = tgt_valid;
      end
      default: begin
      end
    endcase
  end

  // Stage 4 registers
  logic s4_agent_ok_q;
  logic [AGENT_W-1:0] s4_agent_q;
  way_t [SF_WAYS-1:0] s4_ways_q;
  logic s4_corr_q;
  logic s4_uncorr_q;
  logic s4_hit_q;
  logic [SF_WAY_W-1:0] s4_hit_way_q;
  logic s4_victim_ok_q;
  logic [SF_WAY_W-1:0] s4_victim_way_q;
  logic s4_blk_valid_q;
  trk_entry_t s4_blk_entry_q;
  logic s4_tgt_found_q;
  logic s4_tgt_expired_q;
  trk_entry_t s4_tgt_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_q <= '0;
    end else begin
      s4_q <= s3_q;
    end
  end

  always_ff @(posedge clk_i) begin
    s4_agent_ok_q   <= s3_agent_ok_q;
    s4_agent_q      <= s3_agent_q;
    s4_ways_q       <= s3_ways;
    s4_corr_q       <= s3_read_q && |rd_corr;
    s4_uncorr_q     <= s3_read_q && |rd_uncorr;
    s4_hit_q        <= s3_hit;
    s4_hit_way_q    <= s3_hit_way;
    s4_victim_ok_q  <= s3_victim_ok;
    s4_victim_way_q <= s3_victim_way;
    s4_blk_valid_q  <= blk_valid;
    s4_blk_entry_q  <= blk_entry;
    s4_tgt_found_q  <= s3_tgt_found;
    s4_tgt_expired_q <= tgt_expired;
    s4_tgt_idx_q    <= tgt_idx;
    s4_tgt_gen_q    <= tgt_gen;
    s4_tgt_entry_q  <= tgt_entry;
  end

  // ------------------------------------------------------------------
  // Stage 4, decide

  logic dec_row_write;
  way_t [SF_WAYS-1:0] dec_ways;
  logic [SF_WAYS-1:0][WAY_W-1:0] dec_ways_flat;
  slice_rel_t dec_rel;
  gen_msg_t dec_gen;
  mc_load_t dec_load;
  logic dec_bi_timeout;
  logic dec_park, dec_done, dec_wake;
  logic trk_alloc_raw, trk_upd_raw, pend_wake_any_raw;
  mc_cancel_t dec_cancel_raw;
  err_evt_t tmo_evt_raw;

  csw_slice_decide #(
      .SLICE     (SLICE),
      .FLIT_W    (FLIT_W),
      .NUM_AGENTS(NUM_AGENTS),
      .SET_W     (SET_W)
  ) u_decide (
      .op_i         (s4_q),
      .agent_ok_i   (s4_agent_ok_q),
      .agent_i      (s4_agent_q),
      .configured_i (configured),
      .bcast_i      (sf_bcast_i),
      .ways_i       (s4_ways_q),
      .fix_i        (s4_corr_q || s4_uncorr_q),
      .uncorr_i     (s4_uncorr_q),
      .hit_i        (s4_hit_q),
      .hit_way_i    (s4_hit_way_q),
      .victim_ok_i  (s4_victim_ok_q),
      .victim_way_i (s4_victim_way_q),
      .blk_valid_i  (s4_blk_valid_q),
      .blk_entry_i  (s4_blk_entry_q),
      .tgt_found_i  (s4_tgt_found_q),
      .tgt_idx_i    (s4_tgt_idx_q),
      .tgt_gen_i    (s4_tgt_gen_q),
      .tgt_entry_i  (s4_tgt_entry_q),
      .tgt_cold_i   (s4_tgt_cold),
      .tgt_expired_i(s4_tgt_expired_q),
      .free_any_i   (free_any),
      .free_req_i   (free_req),
      .free_idx_i   (free_idx),
      .free_gen_i   (free_gen),
      .row_write_o  (dec_row_write),
      .row_ways_o   (dec_ways_flat),
      .alloc_o      (trk_alloc_raw),
      .alloc_entry_o(alloc_entry),
      .alloc_cold_o (alloc_cold),
      .upd_o        (trk_upd_raw),
      .upd_entry_o  (upd_entry),
      .upd_cold_o   (upd_cold),
      .close_o      (trk_close),
      .park_o       (dec_park),
      .park_any_o   (pend_park_any),
      .park_wait_o  (pend_wait),
      .done_o       (dec_done),
      .wake_o       (dec_wake),
      .wake_any_o   (pend_wake_any_raw),
      .rel_o        (dec_rel),
      .gen_o        (dec_gen),
      .mc_load_o    (dec_load),
      .mc_cancel_o  (dec_cancel_raw),
      .tmo_evt_o    (tmo_evt_raw),
      .bi_timeout_o (dec_bi_timeout)
  );

  // Decide results count only for a valid operation
  assign dec_ways       = dec_ways_flat;
  assign trk_alloc      = s4_q.valid && trk_alloc_raw;
  assign trk_upd        = s4_q.valid && trk_upd_raw;
  assign pend_park      = s4_q.valid && dec_park;
  assign pend_done      = s4_q.valid && dec_done;
  assign pend_wake      = s4_q.valid && dec_wake;
  assign pend_wake_any  = s4_q.valid && pend_wake_any_raw;
  assign dec_cancel     = s4_q.valid ? dec_cancel_raw : '0;
  assign tmo_evt        = s4_q.valid ? tmo_evt_raw : '0;
  // The engine sees loads and cancels a cycle after decide, in decide order
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_load_o   <= '0;
      mc_cancel_o <= '0;
    end else begin
      mc_load_o   <= s4_q.valid ? dec_load : '0;
      mc_cancel_o <= dec_cancel;
    end
  end
  assign sf_bi_timeout_o = s4_q.valid && dec_bi_timeout;
  assign sf_uncorr_o    = s4_q.valid && s4_uncorr_q;

  // Reservations given back at decide, and queue pops
  assign back_rel  = s4_q.valid && slice_op_releases(s4_q.kind) && !dec_rel.valid;
  assign back_gen  = s4_q.valid && slice_op_generates(s4_q.kind) && !dec_gen.valid;
  assign back_tmo  = s4_q.valid && s4_q.kind == SOP_TIMEOUT && !tmo_evt_raw.valid;
  assign back_pend = s4_q.valid && (s4_q.retry ? dec_done : !dec_park) &&
      s4_q.kind inside {SOP_LOOKUP, SOP_SNOOP};
  assign back_lkp  = back_pend && s4_q.kind == SOP_LOOKUP;
  assign pop_rel   = rel_valid && rel_ready_i;
  assign pop_gen   = gen_valid && gen_ready_i;
  assign pop_tmo   = tmo_evt_valid && !ecc_evt.valid;

  // Array errors, one event per row
  always_comb begin
    ecc_evt       = '0;
    ecc_evt.valid = s4_q.valid && (s4_corr_q || s4_uncorr_q);
    ecc_evt.etype = s4_uncorr_q ? ERR_SF_UNCORR : ERR_SF_CORR;
    ecc_evt.port  = s4_q.port;
    ecc_evt.hdr   = s4_q.hdr;
  end

  // ------------------------------------------------------------------
  // Stage 5, write

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
      s5_write_q <= 1'b0;
      s5_set_q   <= '0;
    end else begin
      s5_valid_q <= s4_q.valid;
      s5_write_q <= s4_q.valid && dec_row_write;
      s5_set_q   <= set_of(s4_q.hdr.addr);
    end
  end

  always_ff @(posedge clk_i) begin
    s5_ways_q <= dec_ways;
  end

  // ------------------------------------------------------------------
  // Output queues

  logic rel_fifo_ready, gen_fifo_ready;
  slice_rel_t rel_data;
  gen_msg_t gen_data;

  csw_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(slice_rel_t))
  ) u_rel_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s4_q.valid && dec_rel.valid),
      .ready_o(rel_fifo_ready),
      .data_i (dec_rel),
      .valid_o(rel_valid),
      .ready_i(rel_ready_i),
      .data_o (rel_data),
      .count_o(rel_count)
  );

  csw_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .WIDTH($bits(gen_msg_t))
  ) u_gen_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(s4_q.valid && dec_gen.valid),
      .ready_o(gen_fifo_ready),
      .data_i (dec_gen),
      .valid_o(gen_valid),
      .ready_i(gen_ready_i),
      .data_o (gen_data),
      .count_o(gen_count)
  );

  always_comb begin
    rel_o       = rel_data;
    rel_o.valid = rel_valid;
    gen_o       = gen_data;
    gen_o.valid = gen_valid;
  end

  // Room in the queues is reserved in arbitrate, so their ready is not used
  logic unused_signals;
  assign unused_signals = ^{agent_gnt, rel_fifo_ready, gen_fifo_ready,
                            tmo_evt_fifo_ready};

  // Checks
  logic s2_buffered;

  always_comb begin
    s2_buffered = 1'b0;
    for (int unsigned row = 0; row < NUM_WBUF; row++) begin
      s2_buffered |= wbuf_valid[row] && wbuf_set[row] == set_of(s2_q.hdr.addr);
    end
  end

  `CSW_ASSERT_INIT(ParamCheck, SLICE < NUM_SLICES && NUM_AGENTS <= MAX_AGENTS &&
                   SF_ENTRIES >= 16384 && (SF_ENTRIES & (SF_ENTRIES - 1)) == 0)
  `CSW_ASSERT(NoOpBeforeInit, !sf_init_done_o |-> !upd_ready_o && !snp_ready_o && !lkp_ready_o)
  `CSW_ASSERT(UpdOpKind, upd_op_i.valid |-> upd_op_i.kind inside
              {COP_COUNT, COP_COMPLETE, COP_EVICT_DONE, COP_BI_RSP})
  `CSW_ASSERT(SnpOpKind, snp_op_i.valid |-> snp_op_i.kind == COP_SNOOP)
  `CSW_ASSERT(LkpOpKind, lkp_op_i.valid |-> lkp_op_i.kind == COP_LOOKUP)
  `CSW_ASSERT(OpSlice, s2_q.valid && s2_q.kind inside {SOP_LOOKUP, SOP_SNOOP, SOP_COUNT,
              SOP_COMPLETE, SOP_EVICT_DONE, SOP_BI_RSP} |->
              s2_q.hdr.addr[SLICE_W-1:0] == SLICE_W'(SLICE))
  `CSW_ASSERT(RelRoom, s4_q.valid && dec_rel.valid |-> rel_count < QCNT_W'(QUEUE_DEPTH))
  `CSW_ASSERT(GenRoom, s4_q.valid && dec_gen.valid |-> gen_count < QCNT_W'(QUEUE_DEPTH))
  `CSW_ASSERT(TmoEvtRoom, tmo_evt.valid |-> 32'(tmo_evt_count) < TMO_EVT_DEPTH)
  `CSW_ASSERT(OneTrackerWrite, !(trk_alloc && trk_upd))
  `CSW_ASSERT(NoSameSetInFlight, s2_q.valid && s3_q.valid |->
              set_of(s2_q.hdr.addr) != set_of(s3_q.hdr.addr))
  `CSW_ASSERT(NoReadOfBufferedRow, s2_read |-> !s2_buffered)

  // A read waits for the write buffer at most four cycles in a row
  logic [2:0] s2_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_held_q <= '0;
    end else if (s2_stall) begin
      s2_held_q <= s2_held_q + 1'b1;
    end else begin
      s2_held_q <= '0;
    end
  end

  `CSW_ASSERT(ReadHeldAtMostFour, s2_held_q <= 3'd4)

endmodule
