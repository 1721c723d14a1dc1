// Exclusive ownership and timeouts in the coherence tracker, checked in the
// simulator only
//
// A line has at most one blocking entry (a REQ, or a BI that holds a way).
// The check runs where an entry becomes blocking, against every other valid
// blocking entry on its line that is not closed in the same cycle, and an
// open entry keeps its line. A BI entry keeps its way until every answer is
// counted or it has expired. An entry closes within TRK_TIMEOUT + 2 ticks of
// opening, plus the cycles in which an expired entry waited for the pipeline
// to take it and, after a write that lowered TRK_TIMEOUT, 12 ticks. An
// expired REQ entry that waits for its Complete is left out, as the
// specification allows.
module csw_trk_props
  import csw_pkg::*;
#(
    parameter int unsigned ENTRIES = TRK_ENTRIES,
    // Time counters are exact while a run stays shorter than 2**TIME_W
    // cycles, so a bounded proof can narrow them
    parameter int unsigned TIME_W  = 64
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [ENTRIES-1:0] valid_q,
    input trk_entry_t [ENTRIES-1:0] entry_q,
    input logic                         alloc_i,
    input trk_entry_t                   alloc_entry_i,
    input logic       [  TRK_IDX_W-1:0] free_idx_o,
    input logic                         upd_i,
    input logic       [  TRK_IDX_W-1:0] upd_idx_i,
    input trk_entry_t                   upd_entry_i,
    input logic                         close_i,
    input logic       [ENTRIES-1:0] expired_q,
    input logic       [           15:0] timeout_i,
    input logic                         tmo_valid_o,
    input logic                         tmo_take_i
);

  function automatic logic blocking(trk_entry_t entry);
    return entry.kind == TRK_REQ || (entry.kind == TRK_BI && entry.way_valid);
  endfunction

  // Other blocking entries on the line of the allocated and the updated entry
  logic [ENTRIES-1:0] alloc_clash, upd_clash;

  for (genvar e = 0; e < ENTRIES; e++) begin : g_entry
    logic stays;

    assign stays = valid_q[e] && blocking(
        entry_q[e]
    ) && !(upd_i && close_i && upd_idx_i == TRK_IDX_W'(e));
    assign alloc_clash[e] = stays && entry_q[e].line == alloc_entry_i.line;
    assign upd_clash[e] = stays && upd_idx_i != TRK_IDX_W'(e) &&
        entry_q[e].line == upd_entry_i.line;
  end

  // Entries that become blocking in this cycle
  logic alloc_blocks, upd_blocks;

  assign alloc_blocks = alloc_i && blocking(alloc_entry_i);
  assign upd_blocks   = upd_i && !close_i && blocking(upd_entry_i) && !blocking(entry_q[upd_idx_i]);

  AllocOwnsLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !alloc_blocks || alloc_clash == '0);
  UpdateOwnsLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !upd_blocks || upd_clash == '0);

  // An open entry keeps its line
  UpdateKeepsLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(upd_i && valid_q[upd_idx_i]) || upd_entry_i.line == entry_q[upd_idx_i].line);

  // A BI entry holds its way until its answers are in
  logic bi_upd, bi_counted;

  assign bi_upd = upd_i && valid_q[upd_idx_i] && entry_q[upd_idx_i].kind == TRK_BI &&
      entry_q[upd_idx_i].way_valid;
  assign bi_counted = upd_entry_i.waiting == '0 || expired_q[upd_idx_i];

  BiBlocksUntilCounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !bi_upd || (close_i ? bi_counted : upd_entry_i.way_valid || bi_counted));

  // Time each entry has been open
  localparam int unsigned LATE_TICKS = 12;

  typedef logic [TIME_W-1:0] time_t;

  time_t now_q, stall_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q   <= 0;
      stall_q <= 0;
    end else begin
      now_q   <= now_q + 1;
      stall_q <= stall_q + time_t'(tmo_valid_o && !tmo_take_i);
    end
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_time
    time_t opened_q, stall_at_q;
    logic [15:0] timeout_q;
    logic lowered_q;
    time_t limit;
    logic exempt;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        opened_q   <= 0;
        stall_at_q <= 0;
        timeout_q  <= 0;
        lowered_q  <= 1'b0;
      end else if (alloc_i && free_idx_o == TRK_IDX_W'(e)) begin
        opened_q   <= now_q;
        stall_at_q <= stall_q;
        timeout_q  <= timeout_i;
        lowered_q  <= 1'b0;
      end else if (timeout_i < timeout_q) begin
        lowered_q <= 1'b1;
      end
    end

    assign limit = time_t'((time_t'(timeout_q) + time_t'(2) + time_t'(lowered_q ? LATE_TICKS : 0)) *
                           time_t'(TICK_CYCLES)) + (stall_q - stall_at_q);
    assign exempt = timeout_q == 0 ||
        (entry_q[e].kind == TRK_REQ && !entry_q[e].completed && expired_q[e]);

    FreedInTime :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(valid_q[e] && !exempt) || now_q - opened_q <= limit);
  end

  logic unused;
  assign unused = ^free_idx_o;

endmodule
