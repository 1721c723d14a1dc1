// Proof wrapper of csw_trk: free opens, updates and closes under the
// pipeline's contract, reset in the first cycle and whenever the inputs ask
// for it
//
// Every open searches its own line in the same cycle, so the block summary
// the wrapper reads is never stale. The slice pipeline gets the same
// answer a few stages later and forwards the operations between, which this
// proof does not cover.
module csw_trk_formal
  import csw_pkg::*;
#(
    parameter int unsigned ENTRIES = 4,
    parameter int unsigned KEPT    = 1,
    parameter int unsigned TIMEOUT = 0,
    parameter int unsigned TIME_W  = 64
) (
    input logic                   clk_i,
    input logic                   reset_i,
    input logic                   alloc_i,
    input trk_entry_t             alloc_entry_i,
    input logic                   upd_i,
    input logic [ TRK_IDX_W-1:0]  upd_idx_i,
    input trk_entry_t             upd_entry_i,
    input logic                   close_i,
    input logic [   AGENT_W-1:0]  agent_i,
    input logic                   tmo_take_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  function automatic logic blocking(trk_entry_t entry);
    return entry.kind == TRK_REQ || (entry.kind == TRK_BI && entry.way_valid);
  endfunction

  // Update reads its entry through the read port
  logic [ENTRIES-1:0] line_hit;
  logic [ENTRIES-1:0] upd_sel;

  always_comb begin
    upd_sel = '0;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      upd_sel[e] = upd_i && upd_idx_i == TRK_IDX_W'(e);
    end
  end

  logic [SF_WAYS-1:0] lock_ways;
  logic blk_valid, wait_valid;
  logic [ENTRIES-1:0] blk_gnt, wait_gnt;
  logic [TRK_IDX_W-1:0] blk_idx, wait_idx;
  logic rd_valid, rd_expired;
  logic [TRK_GEN_W-1:0] rd_gen;
  trk_entry_t rd_entry, blk_entry;
  logic free_any, free_req;
  logic [TRK_IDX_W-1:0] free_idx;
  logic [TRK_GEN_W-1:0] free_gen;
  trk_cold_t cold_rdata;
  logic tmo_valid;
  logic [TRK_IDX_W-1:0] tmo_idx;
  logic [TRK_GEN_W-1:0] tmo_gen;
  logic [LINE_W-1:0] tmo_line;

  csw_trk #(
      .NUM_AGENTS(2),
      .ENTRIES   (ENTRIES),
      .KEPT      (KEPT)
  ) u_trk (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .srch_line_i  (alloc_entry_i.line),
      .line_hit_o   (line_hit),
      .lock_ways_o  (lock_ways),
      .line_hit_i   (line_hit),
      .agent_i      (agent_i),
      .blk_valid_o  (blk_valid),
      .blk_gnt_o    (blk_gnt),
      .blk_idx_o    (blk_idx),
      .wait_valid_o (wait_valid),
      .wait_gnt_o   (wait_gnt),
      .wait_idx_o   (wait_idx),
      .rd_sel_i     (upd_sel),
      .rd_valid_o   (rd_valid),
      .rd_expired_o (rd_expired),
      .rd_gen_o     (rd_gen),
      .rd_entry_o   (rd_entry),
      .blk_entry_o  (blk_entry),
      .free_any_o   (free_any),
      .free_req_o   (free_req),
      .free_idx_o   (free_idx),
      .free_gen_o   (free_gen),
      .alloc_i      (alloc_i),
      .alloc_entry_i(alloc_entry_i),
      .upd_i        (upd_i),
      .upd_idx_i    (upd_idx_i),
      .upd_entry_i  (upd_entry_i),
      .upd_gen_i    (rd_gen),
      .close_i      (close_i),
      .cold_re_i    (1'b0),
      .cold_raddr_i ('0),
      .cold_rdata_o (cold_rdata),
      .cold_we_i    (1'b0),
      .cold_waddr_i ('0),
      .cold_wdata_i ('0),
      .timeout_i    (16'(TIMEOUT)),
      .tmo_enable_i (1'b1),
      .tmo_valid_o  (tmo_valid),
      .tmo_idx_o    (tmo_idx),
      .tmo_gen_o    (tmo_gen),
      .tmo_line_o   (tmo_line),
      .tmo_take_i   (tmo_take_i)
  );

  csw_trk_props #(
      .ENTRIES(ENTRIES),
      .TIME_W (TIME_W)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .valid_q      (u_trk.valid_q),
      .entry_q      (u_trk.entry_q),
      .alloc_i      (alloc_i),
      .alloc_entry_i(alloc_entry_i),
      .free_idx_o   (free_idx),
      .upd_i        (upd_i),
      .upd_idx_i    (upd_idx_i),
      .upd_entry_i  (upd_entry_i),
      .close_i      (close_i),
      .expired_q    (u_trk.expired_q),
      .timeout_i    (16'(TIMEOUT)),
      .tmo_valid_o  (tmo_valid),
      .tmo_take_i   (tmo_take_i)
  );

  // Pipeline contract
  logic open_ok, upd_ok, bi_ok, take_ok, tmo_live;

  assign tmo_live = u_trk.valid_q[tmo_idx[$clog2(ENTRIES)-1:0]] &&
      u_trk.gen_q[tmo_idx[$clog2(ENTRIES)-1:0]] == tmo_gen;

  always_comb begin
    // Opens take a free entry, REQ only below the limit, and a blocking
    // open only where its line has no blocking entry
    open_ok = !alloc_i || (free_any && (alloc_entry_i.kind != TRK_REQ || free_req) &&
                           alloc_entry_i.kind != 2'd3 && (!blocking(alloc_entry_i) || !blk_valid));
    // Updates reach open entries only, keep the kind and the line, and
    // never make an entry blocking
    upd_ok = !upd_i || (32'(upd_idx_i) < ENTRIES && rd_valid && !alloc_i &&
                        upd_entry_i.kind == rd_entry.kind &&
                        upd_entry_i.line == rd_entry.line &&
                        (close_i || !blocking(upd_entry_i) || blocking(rd_entry)));
    // A BI entry keeps its way until its answers are in or it expired
    bi_ok = !(upd_i && rd_entry.kind == TRK_BI && rd_entry.way_valid) ||
        upd_entry_i.waiting == '0 || rd_expired ||
        (!close_i && upd_entry_i.way_valid);
    // A taken expiry closes its entry in the same cycle, if still open
    take_ok = (!tmo_take_i || tmo_valid) &&
        (!tmo_take_i || !tmo_live ||
         (upd_i && close_i && upd_idx_i == tmo_idx));
  end

  always_comb begin
    if (rst_n) begin
      OpenContract : assume (open_ok);
      UpdateContract : assume (upd_ok);
      BiContract : assume (bi_ok);
      TakeContract : assume (take_ok);
    end
  end

  // At most one blocking entry per line, and the search reports it
  logic [ENTRIES-1:0] holds;
  logic pairs_ok;
  logic [ENTRIES-1:0] seen_ok;

  always_comb begin
    pairs_ok = 1'b1;
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      holds[e] = u_trk.valid_q[e] && blocking(u_trk.entry_q[e]);
      seen_ok[e] = !holds[e] || u_trk.entry_q[e].line != alloc_entry_i.line || blk_valid;
    end
    for (int unsigned e = 0; e < ENTRIES; e++) begin
      for (int unsigned f = e + 1; f < ENTRIES; f++) begin
        if (holds[e] && holds[f] && u_trk.entry_q[e].line == u_trk.entry_q[f].line) begin
          pairs_ok = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      OneOwnerPerLine : assert (pairs_ok);
      BlockerSeen : assert (&seen_ok);
    end
  end

  // With the timers off the props' timers stay at zero, which the
  // induction needs to be told
  if (TIMEOUT == 0) begin : g_untimed
    for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
      always_comb begin
        if (rst_n) begin
          TimerOff : assert (u_props.g_time[e].timeout_q == 0);
        end
      end
    end
  end

  logic unused;
  assign unused = ^{lock_ways, wait_valid, wait_gnt, wait_idx, blk_gnt, blk_idx, blk_entry,
                    free_gen, cold_rdata, tmo_line};

endmodule
