// Pending table of one slice
//
// Parked Lookups and Snoops keep their operation in a RAM and, in flops, the
// tracker entry they wait for or a flag to wait for any close. A wake marks
// the waiting entries woken, and one woken entry at a time, snoops first, is
// read into the retry register that arbitration takes from. A retried entry
// stays allocated until its operation is released or parks again.
`include "csw_assert.svh"

module csw_trk_pend
  import csw_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    rst_ni,
    // Decide stage
    input  logic                    park_i,
    input  slice_op_t               park_op_i,
    input  logic                    park_any_i,
    input  logic [   TRK_IDX_W-1:0] park_wait_i,
    input  logic                    done_i,
    input  logic [  PEND_IDX_W-1:0] done_idx_i,
    input  logic                    wake_i,
    input  logic [   TRK_IDX_W-1:0] wake_idx_i,
    input  logic                    wake_any_i,
    // Retry register
    output slice_op_t               retry_op_o,
    input  logic                    retry_take_i
);

  localparam int unsigned OP_W = $bits(slice_op_t);

  logic [PEND_ENTRIES-1:0] valid_q;
  logic [PEND_ENTRIES-1:0] snoop_q;
  logic [PEND_ENTRIES-1:0] woken_q;
  logic [PEND_ENTRIES-1:0] any_q;
  logic [PEND_ENTRIES-1:0] busy_q;
  logic [PEND_ENTRIES-1:0][TRK_IDX_W-1:0] wait_q;
  logic [PEND_IDX_W:0] used_q;
  logic [PEND_IDX_W:0] lkp_used_q;

  // New entry
  logic [PEND_IDX_W-1:0] free_idx;
  logic free_any;
  logic [PEND_ENTRIES-1:0] free_gnt;
  logic [PEND_ENTRIES-1:0] snoop_gnt;
  logic [PEND_ENTRIES-1:0] lkp_gnt;
  logic park_new;
  logic [PEND_IDX_W-1:0] park_idx;
  logic park_snoop;

  csw_prio_arb #(
      .N(PEND_ENTRIES)
  ) u_free_pick (
      .req_i(~valid_q),
      .gnt_o(free_gnt),
      .idx_o(free_idx),
      .any_o(free_any)
  );

  assign park_new   = park_i && !park_op_i.retry;
  assign park_idx   = park_op_i.retry ? park_op_i.pend_idx : free_idx;
  assign park_snoop = park_op_i.kind == SOP_SNOOP;

  // Retry pick, snoops ahead of Lookups
  logic [PEND_ENTRIES-1:0] snoop_woken;
  logic [PEND_ENTRIES-1:0] lkp_woken;
  logic [PEND_IDX_W-1:0] snoop_pick;
  logic [PEND_IDX_W-1:0] lkp_pick;
  logic snoop_any;
  logic lkp_any;
  logic read;
  logic [PEND_IDX_W-1:0] read_idx;
  logic retry_valid_q;
  logic [PEND_IDX_W-1:0] retry_idx_q;
  logic [OP_W-1:0] read_data;

  assign snoop_woken = woken_q & snoop_q;
  assign lkp_woken   = woken_q & ~snoop_q;

  csw_rr_arb #(
      .N(PEND_ENTRIES)
  ) u_snoop_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (snoop_woken),
      .update_i(read && snoop_any),
      .gnt_o   (snoop_gnt),
      .idx_o   (snoop_pick),
      .any_o   (snoop_any)
  );

  csw_rr_arb #(
      .N(PEND_ENTRIES)
  ) u_lkp_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (lkp_woken),
      .update_i(read && !snoop_any),
      .gnt_o   (lkp_gnt),
      .idx_o   (lkp_pick),
      .any_o   (lkp_any)
  );

  assign read = (snoop_any || lkp_any) && (!retry_valid_q || retry_take_i);
  assign read_idx = snoop_any ? snoop_pick : lkp_pick;

  // Entry flags
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q    <= '0;
      snoop_q    <= '0;
      woken_q    <= '0;
      any_q      <= '0;
      busy_q     <= '0;
      used_q     <= '0;
      lkp_used_q <= '0;
    end else begin
      for (int unsigned p = 0; p < PEND_ENTRIES; p++) begin
        if (wake_any_i && any_q[p]) begin
          woken_q[p] <= valid_q[p] && !busy_q[p];
        end
        if (wake_i && !any_q[p] && wait_q[p] == wake_idx_i) begin
          woken_q[p] <= valid_q[p] && !busy_q[p];
        end
      end
      if (read) begin
        woken_q[read_idx] <= 1'b0;
        busy_q[read_idx]  <= 1'b1;
      end
      if (park_i) begin
        valid_q[park_idx] <= 1'b1;
        snoop_q[park_idx] <= park_snoop;
        woken_q[park_idx] <= 1'b0;
        any_q[park_idx]   <= park_any_i;
        busy_q[park_idx]  <= 1'b0;
      end
      if (done_i) begin
        valid_q[done_idx_i] <= 1'b0;
        woken_q[done_idx_i] <= 1'b0;
        busy_q[done_idx_i]  <= 1'b0;
      end
      used_q <= used_q + (PEND_IDX_W + 1)'(park_new) - (PEND_IDX_W + 1)'(done_i);
      lkp_used_q <= lkp_used_q + (PEND_IDX_W + 1)'(park_new && !park_snoop) -
          (PEND_IDX_W + 1)'(done_i && !snoop_q[done_idx_i]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (park_i) begin
      wait_q[park_idx] <= park_wait_i;
    end
  end


  // Parked operations
  csw_ram_1r1w #(
      .DEPTH          (PEND_ENTRIES),
      .WIDTH          (OP_W),
      .CHECK_COLLISION(1'b0)
  ) u_ops (
      .clk_i  (clk_i),
      .we_i   (park_new),
      .waddr_i(free_idx),
      .wdata_i(park_op_i),
      .re_i   (read),
      .raddr_i(read_idx),
      .rdata_o(read_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_valid_q <= 1'b0;
      retry_idx_q   <= '0;
    end else begin
      if (read) begin
        retry_valid_q <= 1'b1;
        retry_idx_q   <= read_idx;
      end else if (retry_take_i) begin
        retry_valid_q <= 1'b0;
      end
    end
  end

  // The RAM holds its read data until the next read, so it serves as the
  // retry register
  always_comb begin
    retry_op_o          = slice_op_t'(read_data);
    retry_op_o.valid    = retry_valid_q;
    retry_op_o.retry    = 1'b1;
    retry_op_o.pend_idx = retry_idx_q;
  end

  logic unused_grants;
  assign unused_grants = ^{free_gnt, snoop_gnt, lkp_gnt};

  // Checks
  `CSW_ASSERT(ParkHasRoom, park_new |-> free_any)
  `CSW_ASSERT(ParkKind, park_i |-> park_op_i.kind inside {SOP_LOOKUP, SOP_SNOOP})
  `CSW_ASSERT(RetryParkValid, park_i && park_op_i.retry |-> valid_q[park_op_i.pend_idx])
  `CSW_ASSERT(WokenNotBusy, (woken_q & busy_q) == '0)
  `CSW_ASSERT(DoneValid, done_i |-> valid_q[done_idx_i])
  `CSW_ASSERT(NoParkAndDone, !(park_i && done_i))
  `CSW_ASSERT(TakeValid, retry_take_i |-> retry_valid_q)
  `CSW_ASSERT(UsedInRange, used_q <= (PEND_IDX_W + 1)'(PEND_ENTRIES) &&
              lkp_used_q <= (PEND_IDX_W + 1)'(PEND_ENTRIES - PEND_KEPT))

endmodule
