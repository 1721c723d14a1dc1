// Exclusive ownership in the coherence tracker, checked in the simulator only
//
// A line has at most one blocking entry (a REQ, or a BI that holds a way).
// The check runs where an entry becomes blocking, against every other valid
// blocking entry on its line that is not closed in the same cycle.
module csw_trk_props
  import csw_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic       [TRK_ENTRIES-1:0] valid_q,
    input trk_entry_t [TRK_ENTRIES-1:0] entry_q,
    input logic                         alloc_i,
    input trk_entry_t                   alloc_entry_i,
    input logic       [  TRK_IDX_W-1:0] free_idx_o,
    input logic                         upd_i,
    input logic       [  TRK_IDX_W-1:0] upd_idx_i,
    input trk_entry_t                   upd_entry_i,
    input logic                         close_i
);

  function automatic logic blocking(trk_entry_t entry);
    return entry.kind == TRK_REQ || (entry.kind == TRK_BI && entry.way_valid);
  endfunction

  // Other blocking entries on the line of the allocated and the updated entry
  logic [TRK_ENTRIES-1:0] alloc_clash, upd_clash;

  for (genvar e = 0; e < TRK_ENTRIES; e++) begin : g_entry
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
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_blocks |-> alloc_clash == '0);
  UpdateOwnsLine :
  assert property (@(posedge clk_i) disable iff (!rst_ni) upd_blocks |-> upd_clash == '0);

  logic unused;
  assign unused = ^free_idx_o;

endmodule
