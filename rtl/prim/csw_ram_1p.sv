// Single-port RAM
//
// Small arrays are flops. Arrays over FLOP_LIMIT bits are tiled from the
// platform's single-port SRAM macros, picking the macro type with the
// smallest placed footprint. A read (req_i with we_i low) returns its data in
// the next cycle, and the data holds until the next access.
`include "csw_assert.svh"

module csw_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk_i,
    input  logic                     req_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] addr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_LIMIT = 4096;

  // Macro types, sizes in units of 10 nm
  localparam int unsigned NUM_KINDS = 5;
  localparam int unsigned KIND_256X32 = 0;
  localparam int unsigned KIND_128X64 = 1;
  localparam int unsigned KIND_64X256 = 2;
  localparam int unsigned KIND_256X256 = 3;
  localparam int unsigned KIND_2048X39 = 4;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{256, 128, 64, 256, 2048};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{32, 64, 256, 256, 39};
  localparam longint unsigned KIND_SIZE_X[NUM_KINDS] = '{836, 1672, 3325, 3325, 2033};
  localparam longint unsigned KIND_SIZE_Y[NUM_KINDS] = '{4200, 2160, 4680, 8400, 16660};
  localparam longint unsigned HALO = 1000;

  // We count each macro with the 10 um placement halo on every side, so a
  // few large macros win over many small ones unless most of their bits
  // would go unused.
  function automatic int unsigned pick_kind();
    longint unsigned best_cost;
    longint unsigned cost;
    int unsigned best_kind;
    int unsigned tiles;
    best_cost = '1;
    best_kind = 0;
    for (int unsigned kind = 0; kind < NUM_KINDS; kind++) begin
      tiles = ((DEPTH + KIND_DEPTH[kind] - 1) / KIND_DEPTH[kind]) *
          ((WIDTH + KIND_WIDTH[kind] - 1) / KIND_WIDTH[kind]);
      cost = longint'(tiles) * (KIND_SIZE_X[kind] + 2 * HALO) * (KIND_SIZE_Y[kind] + 2 * HALO);
      if (cost < best_cost) begin
        best_cost = cost;
        best_kind = kind;
      end
    end
    return best_kind;
  endfunction

  if (DEPTH * WIDTH <= FLOP_LIMIT) begin : g_flop

    // Flop array, no reset on the data
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;
    logic [WIDTH-1:0] rdata_q;
    logic read;
    logic write;

    assign read  = req_i && !we_i;
    assign write = req_i && we_i;

    always_ff @(posedge clk_i) begin
      if (write) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    localparam int unsigned KIND = pick_kind();
    localparam int unsigned MACRO_DEPTH = KIND_DEPTH[KIND];
    localparam int unsigned MACRO_WIDTH = KIND_WIDTH[KIND];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PAD_WIDTH = COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROWS-1:0] enable_row;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    // Address split
    if (ROWS == 1) begin : g_one_row

      always_comb begin
        macro_addr = '0;
        macro_addr[ADDR_W-1:0] = addr_i;
      end
      assign enable_row = req_i;
      assign rdata_o = row_rdata[0][WIDTH-1:0];

    end else begin : g_rows

      localparam int unsigned ROW_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_W-1:0] row_sel;
      logic [ROW_W-1:0] read_sel_q;

      assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
      assign row_sel = addr_i[ADDR_W-1:MACRO_ADDR_W];

      for (genvar row = 0; row < ROWS; row++) begin : g_sel
        assign enable_row[row] = req_i && (row_sel == ROW_W'(row));
      end

      // Not reset because it only picks among read data, which is undefined
      // until the first read anyway.
      always_ff @(posedge clk_i) begin
        if (req_i && !we_i) begin
          read_sel_q <= row_sel;
        end
      end

      assign rdata_o = row_rdata[read_sel_q][WIDTH-1:0];

    end

    // Macro tiles
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar col = 0; col < COLS; col++) begin : g_col

        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[col*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[row][col*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        if (KIND == KIND_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (enable_row[row]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (enable_row[row]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable_row[row]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (enable_row[row]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end else if (KIND == KIND_2048X39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (enable_row[row]),
              .we_in  (we_i),
              .addr_in(macro_addr),
              .wd_in  (tile_wdata),
              .rd_out (tile_rdata)
          );
        end

      end
    end

    if (PAD_WIDTH > WIDTH) begin : g_pad
      logic unused_pad;
      always_comb begin
        unused_pad = 1'b0;
        for (int unsigned row = 0; row < ROWS; row++) begin
          unused_pad ^= ^row_rdata[row][PAD_WIDTH-1:WIDTH];
        end
      end
    end

  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, DEPTH >= 2 && WIDTH >= 1)
  `CSW_ASSERT(RequestKnown, !$isunknown(req_i), clk_i, 1'b1)
  `CSW_ASSERT(AccessKnown, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_range_check
    // Begins at the second edge, as in the 1R1W wrapper
    `CSW_ASSERT(AddrInRange, 1'b1 |=> (req_i |-> addr_i < ADDR_W'(DEPTH)), clk_i, 1'b1)
  end

endmodule
