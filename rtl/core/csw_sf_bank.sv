// Snoop filter bank: two one-port sub-banks of SECDED-coded set rows
//
// Sets alternate between the sub-banks by their low bit. A read returns the
// decoded ways of a set in the next cycle, with a corrected and an
// uncorrectable flag per way. A read has the port first, and a write that
// meets it waits in a small row buffer of its sub-bank until the port is free.
// After reset, and on sweep_i, every row of both sub-banks is written
// invalid, one row per cycle in each, while sweep_busy_o is high.
`include "csw_assert.svh"

module csw_sf_bank
  import csw_pkg::*;
#(
    parameter int unsigned SF_ENTRIES = 131072,
    parameter int unsigned NUM_AGENTS = 16,
    parameter int unsigned SET_W      = $clog2(SF_ENTRIES / NUM_SLICES / SF_WAYS),
    parameter int unsigned TAG_W      = ADDR_W - SLICE_W - SET_W,
    parameter int unsigned WAY_W      = 1 + TAG_W + NUM_AGENTS + SF_RANK_W,
    parameter int unsigned BUF_ROWS   = 2
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Sweep
    input  logic                           sweep_i,
    output logic                           sweep_busy_o,
    // Read, data in the next cycle
    input  logic                           rd_i,
    input  logic [SET_W-1:0]               rd_set_i,
    output logic [SF_WAYS-1:0][WAY_W-1:0]  rd_ways_o,
    output logic [SF_WAYS-1:0]             rd_corr_o,
    output logic [SF_WAYS-1:0]             rd_uncorr_o,
    // A read of this set must wait a cycle for a buffered write
    output logic                           rd_block_o,
    // Write
    input  logic                           wr_i,
    input  logic [SET_W-1:0]               wr_set_i,
    input  logic [SF_WAYS-1:0][WAY_W-1:0]  wr_ways_i,
    // Buffered writes, whose sets must not be read
    output logic [2*BUF_ROWS-1:0]            buf_valid_o,
    output logic [2*BUF_ROWS-1:0][SET_W-1:0] buf_set_o
);

  localparam int unsigned ROWS = (1 << SET_W) / 2;
  localparam int unsigned ROW_IDX_W = SET_W - 1;
  localparam int unsigned CODE_W = csw_sf_secded_pkg::code_width(WAY_W);
  localparam int unsigned ROW_W = SF_WAYS * CODE_W;
  localparam int unsigned NUM_SUBS = 2;
  localparam int unsigned BUF_WAIT = 16;
  localparam int unsigned BUF_PTR_W = $clog2(BUF_ROWS);
  localparam int unsigned BUF_WAIT_W = $clog2(BUF_WAIT + 1);

  // Sweep counter
  logic sweep_q;
  logic [ROW_IDX_W-1:0] sweep_row_q;
  logic sweep_last;

  assign sweep_last = sweep_row_q == ROW_IDX_W'(ROWS - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_i) begin
      sweep_q     <= 1'b1;
      sweep_row_q <= '0;
    end else if (sweep_q) begin
      sweep_q     <= !sweep_last;
      sweep_row_q <= sweep_row_q + 1'b1;
    end
  end

  assign sweep_busy_o = sweep_q;

  // Write data, and an invalid row with ranks 0 to 15 for the sweep. The
  // sweep row is encoded apart (to constants), so the sweep flag selects
  // after the encoders instead of feeding their XOR trees.
  logic [SF_WAYS-1:0][WAY_W-1:0] sweep_ways;
  logic [ROW_W-1:0] data_row;
  logic [ROW_W-1:0] sweep_row;

  always_comb begin
    for (int unsigned way = 0; way < SF_WAYS; way++) begin
      sweep_ways[way] = WAY_W'(way);
    end
  end

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_enc
    csw_sf_secded_enc #(
        .DATA_W(WAY_W)
    ) u_enc (
        .data_i(wr_ways_i[way]),
        .code_o(data_row[way*CODE_W+:CODE_W])
    );

    csw_sf_secded_enc #(
        .DATA_W(WAY_W)
    ) u_sweep_enc (
        .data_i(sweep_ways[way]),
        .code_o(sweep_row[way*CODE_W+:CODE_W])
    );
  end

  // Sub-banks
  logic [NUM_SUBS-1:0][ROW_W-1:0] sub_rdata;
  // One copy of the read sub-bank per way. A single register would drive
  // the select of every bit of the row, and its buffer tree took a fifth of
  // the cycle ahead of the decoders.
  logic [SF_WAYS-1:0] rd_sub_q;

  logic [NUM_SUBS-1:0] sub_block;

  for (genvar sub = 0; sub < NUM_SUBS; sub++) begin : g_sub

    logic rd_here;
    logic wr_here;
    logic [BUF_ROWS-1:0] buf_valid_q;
    logic [BUF_ROWS-1:0][ROW_IDX_W-1:0] buf_row_idx_q;
    logic [BUF_ROWS-1:0][ROW_W-1:0] buf_row_q;
    logic [BUF_ROWS-1:0][BUF_WAIT_W-1:0] buf_wait_q;
    logic [BUF_PTR_W-1:0] buf_head_q;
    logic [BUF_PTR_W-1:0] buf_tail_q;
    logic buf_any;
    logic buf_full;
    logic buf_write;
    logic buf_load;
    logic req;
    logic we;
    logic [ROW_IDX_W-1:0] addr;
    logic [ROW_W-1:0] wdata;

    assign rd_here = rd_i && rd_set_i[0] == 1'(sub);
    assign wr_here = wr_i && wr_set_i[0] == 1'(sub);

    // The rows form a queue, and the oldest drains first. Buffered rows are
    // of different sets, because a buffered set is busy in arbitrate.
    assign buf_any  = |buf_valid_q;
    assign buf_full = &buf_valid_q;

    // A read is held for a cycle when every row is full and another write
    // comes, or when the oldest row has waited BUF_WAIT cycles, so a run of
    // reads on one sub-bank cannot keep a write out for long.
    assign sub_block[sub] = buf_any &&
        ((buf_full && wr_here) || 32'(buf_wait_q[buf_head_q]) >= BUF_WAIT);

    // Port use: the sweep, then a read, then the oldest buffered row, then
    // the new write. A write that finds the port taken or a row waiting is
    // buffered.
    assign buf_write = !sweep_q && !rd_here && buf_any;
    assign buf_load  = wr_here && (rd_here || buf_any);

    always_comb begin
      wdata = data_row;
      if (sweep_q) begin
        req   = 1'b1;
        we    = 1'b1;
        addr  = sweep_row_q;
        wdata = sweep_row;
      end else if (rd_here) begin
        req  = 1'b1;
        we   = 1'b0;
        addr = rd_set_i[SET_W-1:1];
      end else if (buf_any) begin
        req   = 1'b1;
        we    = 1'b1;
        addr  = buf_row_idx_q[buf_head_q];
        wdata = buf_row_q[buf_head_q];
      end else begin
        req  = wr_here;
        we   = 1'b1;
        addr = wr_set_i[SET_W-1:1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_valid_q   <= '0;
        buf_row_idx_q <= '0;
        buf_wait_q    <= '0;
        buf_head_q    <= '0;
        buf_tail_q    <= '0;
      end else begin
        for (int unsigned slot = 0; slot < BUF_ROWS; slot++) begin
          if (buf_load && buf_tail_q == BUF_PTR_W'(slot)) begin
            buf_valid_q[slot]   <= 1'b1;
            buf_row_idx_q[slot] <= wr_set_i[SET_W-1:1];
            buf_wait_q[slot]    <= '0;
          end else if (buf_write && buf_head_q == BUF_PTR_W'(slot)) begin
            buf_valid_q[slot] <= 1'b0;
            buf_wait_q[slot]  <= '0;
          end else if (buf_valid_q[slot]) begin
            buf_wait_q[slot] <= buf_wait_q[slot] + 1'b1;
          end
        end
        if (buf_write) begin
          buf_head_q <= buf_head_q + 1'b1;
        end
        if (buf_load) begin
          buf_tail_q <= buf_tail_q + 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      for (int unsigned slot = 0; slot < BUF_ROWS; slot++) begin
        if (buf_load && buf_tail_q == BUF_PTR_W'(slot)) begin
          buf_row_q[slot] <= data_row;
        end
      end
    end

    for (genvar slot = 0; slot < BUF_ROWS; slot++) begin : g_buf_out
      assign buf_valid_o[sub*BUF_ROWS+slot] = buf_valid_q[slot];
      assign buf_set_o[sub*BUF_ROWS+slot]   = {buf_row_idx_q[slot], 1'(sub)};
    end

    csw_ram_1p #(
        .DEPTH(ROWS),
        .WIDTH(ROW_W)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (req),
        .we_i   (we),
        .addr_i (addr),
        .wdata_i(wdata),
        .rdata_o(sub_rdata[sub])
    );

    `CSW_ASSERT(NoReadOnFullBuffer, !(rd_here && wr_here && buf_full))
    `CSW_ASSERT(NoReadOnSweep, !(rd_here && sweep_q))
    `CSW_ASSERT(NoBufferOverrun, buf_load && buf_full |-> buf_write)
    `CSW_ASSERT(BufferWaitBound, 32'(buf_wait_q[buf_head_q]) <= BUF_WAIT)
    `CSW_ASSERT(HeadIsOldest, buf_any |-> buf_valid_q[buf_head_q])

  end

  assign rd_block_o = sub_block[rd_set_i[0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_sub_q <= '0;
    end else if (rd_i) begin
      rd_sub_q <= {SF_WAYS{rd_set_i[0]}};
    end
  end

  // Read data and decode
  logic [ROW_W-1:0] rd_row;

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_row
    assign rd_row[way*CODE_W+:CODE_W] = sub_rdata[rd_sub_q[way]][way*CODE_W+:CODE_W];
  end

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_dec
    csw_sf_secded_dec #(
        .DATA_W(WAY_W)
    ) u_dec (
        .code_i  (rd_row[way*CODE_W+:CODE_W]),
        .data_o  (rd_ways_o[way]),
        .corr_o  (rd_corr_o[way]),
        .uncorr_o(rd_uncorr_o[way])
    );
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, SET_W >= 2 && WAY_W >= SF_RANK_W + 1 && BUF_ROWS >= 2 &&
                   (BUF_ROWS & (BUF_ROWS - 1)) == 0)
  `CSW_ASSERT(NoAccessInSweep, sweep_q |-> !rd_i && !wr_i && buf_valid_o == '0)
  `CSW_ASSERT(SubCopiesEqual, rd_sub_q == '0 || rd_sub_q == '1)

endmodule
