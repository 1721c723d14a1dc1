// RAM with one read and one write port
//
// Small arrays are flops. Arrays over FLOP_LIMIT bits are tiled from the
// platform's register-file macros, picking the macro type with the smallest
// placed footprint. Read data appears in the cycle after re_i and holds until
// the next read. A read and a write of one address in the same cycle return
// the old data, and CHECK_COLLISION flags any such cycle.
`include "csw_assert.svh"

module csw_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 512,
    parameter bit CHECK_COLLISION = 1'b1
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(DEPTH)-1:0] waddr_i,
    input  logic [        WIDTH-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(DEPTH)-1:0] raddr_i,
    output logic [        WIDTH-1:0] rdata_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned FLOP_LIMIT = 4096;

  // Macro types, sizes in units of 10 nm
  localparam int unsigned NUM_KINDS = 3;
  localparam int unsigned KIND_32X46 = 0;
  localparam int unsigned KIND_64X64 = 1;
  localparam int unsigned KIND_128X64 = 2;
  localparam int unsigned KIND_DEPTH[NUM_KINDS] = '{32, 64, 128};
  localparam int unsigned KIND_WIDTH[NUM_KINDS] = '{46, 64, 64};
  localparam longint unsigned KIND_SIZE_X[NUM_KINDS] = '{608, 836, 836};
  localparam longint unsigned KIND_SIZE_Y[NUM_KINDS] = '{1680, 2800, 3360};
  localparam longint unsigned HALO = 1000;

  // We count each macro with the 10 um placement halo on every side, so a
  // few wide macros win over many narrow ones unless most of their bits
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

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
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

    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [ROWS-1:0] write_row;
    logic [ROWS-1:0] read_row;
    logic [PAD_WIDTH-1:0] wdata_pad;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;

    always_comb begin
      wdata_pad = '0;
      wdata_pad[WIDTH-1:0] = wdata_i;
    end

    // Address split
    if (ROWS == 1) begin : g_one_row

      always_comb begin
        macro_waddr = '0;
        macro_raddr = '0;
        macro_waddr[ADDR_W-1:0] = waddr_i;
        macro_raddr[ADDR_W-1:0] = raddr_i;
      end
      assign write_row = we_i;
      assign read_row  = re_i;
      assign rdata_o   = row_rdata[0][WIDTH-1:0];

    end else begin : g_rows

      localparam int unsigned ROW_W = ADDR_W - MACRO_ADDR_W;

      logic [ROW_W-1:0] write_sel;
      logic [ROW_W-1:0] read_sel;
      logic [ROW_W-1:0] read_sel_q;

      assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
      assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
      assign write_sel = waddr_i[ADDR_W-1:MACRO_ADDR_W];
      assign read_sel = raddr_i[ADDR_W-1:MACRO_ADDR_W];

      for (genvar row = 0; row < ROWS; row++) begin : g_sel
        assign write_row[row] = we_i && (write_sel == ROW_W'(row));
        assign read_row[row]  = re_i && (read_sel == ROW_W'(row));
      end

      // Not reset because it only picks among read data, which is undefined
      // until the first read anyway.
      always_ff @(posedge clk_i) begin
        if (re_i) begin
          read_sel_q <= read_sel;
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

        if (KIND == KIND_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_row[row]),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (write_row[row]),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (KIND == KIND_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_row[row]),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (write_row[row]),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
          );
        end else if (KIND == KIND_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_row[row]),
              .raddr_in (macro_raddr),
              .rdata_out(tile_rdata),
              .wclk     (clk_i),
              .wen_in   (write_row[row]),
              .waddr_in (macro_waddr),
              .wdata_in (tile_wdata),
              .wmask_in ('1)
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
  `CSW_ASSERT(EnablesKnown, !$isunknown({we_i, re_i}), clk_i, 1'b1)
  `CSW_ASSERT(WriteAddrKnown, we_i |-> !$isunknown(waddr_i), clk_i, 1'b1)
  `CSW_ASSERT(ReadAddrKnown, re_i |-> !$isunknown(raddr_i), clk_i, 1'b1)

  // The wrapper has no reset. From a random start state the first clock edge
  // comes before the first reset edge, with enables and addresses from flops
  // that are not reset yet, so these checks begin at the second edge.
  if ((DEPTH & (DEPTH - 1)) != 0) begin : g_range_check
    `CSW_ASSERT(WriteAddrInRange, 1'b1 |=> (we_i |-> waddr_i < ADDR_W'(DEPTH)), clk_i, 1'b1)
    `CSW_ASSERT(ReadAddrInRange, 1'b1 |=> (re_i |-> raddr_i < ADDR_W'(DEPTH)), clk_i, 1'b1)
  end

  if (CHECK_COLLISION) begin : g_collision_check
    `CSW_ASSERT(NoReadWriteCollision, 1'b1 |=> !(we_i && re_i && waddr_i == raddr_i), clk_i, 1'b1)
  end

endmodule
