// Snoop filter bank: two one-port sub-banks of SECDED-coded set rows
//
// Sets alternate between the sub-banks by their low bit. A read returns the
// decoded ways of a set in the next cycle, with a corrected and an
// uncorrectable flag per way. A read has the port first, and a write that
// meets it waits in a one-row buffer of its sub-bank until the port is free.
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
    parameter int unsigned WAY_W      = 1 + TAG_W + NUM_AGENTS + SF_RANK_W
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
    output logic [1:0]                     buf_valid_o,
    output logic [1:0][SET_W-1:0]          buf_set_o
);

  localparam int unsigned ROWS = (1 << SET_W) / 2;
  localparam int unsigned ROW_IDX_W = SET_W - 1;
  localparam int unsigned CODE_W = csw_sf_secded_pkg::code_width(WAY_W);
  localparam int unsigned ROW_W = SF_WAYS * CODE_W;
  localparam int unsigned NUM_SUBS = 2;
  localparam int unsigned BUF_WAIT = 4;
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
    logic buf_valid_q;
    logic [ROW_IDX_W-1:0] buf_row_idx_q;
    logic [ROW_W-1:0] buf_row_q;
    logic [BUF_WAIT_W-1:0] buf_wait_q;
    logic buf_write;
    logic buf_load;
    logic req;
    logic we;
    logic [ROW_IDX_W-1:0] addr;
    logic [ROW_W-1:0] wdata;

    assign rd_here = rd_i && rd_set_i[0] == 1'(sub);
    assign wr_here = wr_i && wr_set_i[0] == 1'(sub);

    // A read is held for a cycle when the buffer is full and a second write
    // comes, or when the buffered row has waited BUF_WAIT cycles, so a run
    // of reads on one sub-bank cannot keep a write out for long.
    assign sub_block[sub] = buf_valid_q && (wr_here || 32'(buf_wait_q) >= BUF_WAIT);

    // Port use: the sweep, then a read, then the buffered row, then the new
    // write. A write that finds the port taken is buffered.
    assign buf_write = !sweep_q && !rd_here && buf_valid_q;
    assign buf_load  = wr_here && (rd_here || buf_valid_q);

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
      end else if (buf_valid_q) begin
        req   = 1'b1;
        we    = 1'b1;
        addr  = buf_row_idx_q;
        wdata = buf_row_q;
      end else begin
        req  = wr_here;
        we   = 1'b1;
        addr = wr_set_i[SET_W-1:1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buf_valid_q   <= 1'b0;
        buf_row_idx_q <= '0;
        buf_wait_q    <= '0;
      end else if (buf_load) begin
        buf_valid_q   <= 1'b1;
        buf_row_idx_q <= wr_set_i[SET_W-1:1];
        buf_wait_q    <= '0;
      end else if (buf_write) begin
        buf_valid_q <= 1'b0;
        buf_wait_q  <= '0;
      end else if (buf_valid_q) begin
        buf_wait_q <= buf_wait_q + 1'b1;
      end
    end

    always_ff @(posedge clk_i) begin
      if (buf_load) begin
        buf_row_q <= data_row;
      end
    end

    assign buf_valid_o[sub] = buf_valid_q;
    assign buf_set_o[sub]   = {buf_row_idx_q, 1'(sub)};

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

    `CSW_ASSERT(NoReadOnFullBuffer, !(rd_here && wr_here && buf_valid_q))
    `CSW_ASSERT(NoReadOnSweep, !(rd_here && sweep_q))
    `CSW_ASSERT(BufferWaitBound, 32'(buf_wait_q) <= BUF_WAIT)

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
  logic [ROW_W-1:0] inject_flip;

`ifndef SYNTHESIS
  // Simulated stored bit errors: a mask per row, XORed into its reads until
  // the row is written again.
  logic [ROW_W-1:0] inject_mask[logic [SET_W-1:0]];
  logic [ROW_W-1:0] inject_read_q;

  task automatic inject(input logic sub_bank, input logic [ROW_IDX_W-1:0] row,
                        input logic [ROW_W-1:0] mask);
    logic [SET_W-1:0] key;
    key = {row, sub_bank};
    if (inject_mask.exists(key)) begin
      inject_mask[key] = inject_mask[key] ^ mask;
    end else begin
      inject_mask[key] = mask;
    end
  endtask

  always_ff @(posedge clk_i) begin
    if (rd_i && !sweep_q) begin
      inject_read_q <= inject_mask.exists(rd_set_i) ? inject_mask[rd_set_i] : '0;
    end
  end

  // The inject task writes the masks too, from the testbench
  /* verilator lint_off MULTIDRIVEN */
  always @(posedge clk_i) begin
    if (sweep_q) begin
      inject_mask.delete();
    end else if (wr_i && inject_mask.exists(wr_set_i)) begin
      inject_mask.delete(wr_set_i);
    end
  end
  /* verilator lint_on MULTIDRIVEN */

  assign inject_flip = inject_read_q;
`else
  assign inject_flip = '0;
`endif

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_row
    assign rd_row[way*CODE_W+:CODE_W] = sub_rdata[rd_sub_q[way]][way*CODE_W+:CODE_W] ^
        inject_flip[way*CODE_W+:CODE_W];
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
  `CSW_ASSERT_INIT(ParamCheck, SET_W >= 2 && WAY_W >= SF_RANK_W + 1)
  `CSW_ASSERT(NoAccessInSweep, sweep_q |-> !rd_i && !wr_i && buf_valid_o == '0)
  `CSW_ASSERT(SubCopiesEqual, rd_sub_q == '0 || rd_sub_q == '1)

endmodule
