// Flop-based FIFO with first-word fall-through
//
// Entries sit in a flop array addressed by a write and a read pointer, and a
// count register gives full and empty. The head is shown on data_o as soon
// as it is written, one cycle after the push. ready_o comes from the count
// alone, so it has no path from ready_i.
`include "csw_assert.svh"

module csw_fifo #(
    parameter int unsigned DEPTH   = 2,
    parameter int unsigned WIDTH   = 8,
    // Top bits of every entry that are reset
    parameter int unsigned RESET_W = 0
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       valid_i,
    output logic                       ready_o,
    input  logic [          WIDTH-1:0] data_i,
    output logic                       valid_o,
    input  logic                       ready_i,
    output logic [          WIDTH-1:0] data_o,
    output logic [$clog2(DEPTH+1)-1:0] count_o
);

  localparam int unsigned PTR_W = DEPTH > 1 ? $clog2(DEPTH) : 1;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [CNT_W-1:0] FULL_COUNT = CNT_W'(DEPTH);
  // Every pointer code names an entry
  localparam bit PTR_DENSE = DEPTH > 1 && (DEPTH & (DEPTH - 1)) == 0;

  logic [DEPTH-1:0][WIDTH-1:0] mem;
  logic [PTR_W-1:0] wr_ptr_d, wr_ptr_q;
  logic [PTR_W-1:0] rd_ptr_d, rd_ptr_q;
  logic [CNT_W-1:0] count_d, count_q;
  logic push, pop;

  assign ready_o = count_q != FULL_COUNT;
  assign valid_o = count_q != '0;
  assign push = valid_i && ready_o;
  assign pop = valid_o && ready_i;

  // Pointers and count
  always_comb begin
    wr_ptr_d = wr_ptr_q;
    rd_ptr_d = rd_ptr_q;
    count_d  = count_q;

    if (push) begin
      wr_ptr_d = (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
    end
    if (pop) begin
      rd_ptr_d = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
    end

    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      rd_ptr_q <= rd_ptr_d;
      count_q  <= count_d;
    end
  end

  // Storage. The top RESET_W bits of every entry are reset, for a field that
  // the user reads while the FIFO is empty. The RTL's index and if statements
  // pass over an unknown value there, but the netlist's gates need not.
  if (RESET_W == 0) begin : g_store
    logic [DEPTH-1:0][WIDTH-1:0] mem_q;

    always_ff @(posedge clk_i) begin
      if (push) begin
        mem_q[wr_ptr_q] <= data_i;
      end
    end

    assign mem = mem_q;
  end else begin : g_store_reset
    logic [DEPTH-1:0][RESET_W-1:0] top_q;
    logic [DEPTH-1:0][WIDTH-RESET_W-1:0] rest_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        top_q <= '0;
      end else if (push) begin
        top_q[wr_ptr_q] <= data_i[WIDTH-1-:RESET_W];
      end
    end

    always_ff @(posedge clk_i) begin
      if (push) begin
        rest_q[wr_ptr_q] <= data_i[WIDTH-RESET_W-1:0];
      end
    end

    for (genvar i = 0; i < DEPTH; i++) begin : g_entry
      assign mem[i] = {top_q[i], rest_q[i]};
    end
  end

  // Read select. Where DEPTH is not a power of two, the pointer's codes past
  // the last entry read zero instead of x, so that equivalence checks of the
  // netlist need no proof that the pointer stays in range.
  if (PTR_DENSE) begin : g_read_index
    assign data_o = mem[rd_ptr_q];
  end else begin : g_read_select
    always_comb begin
      data_o = '0;
      for (int unsigned i = 0; i < DEPTH; i++) begin
        data_o |= {WIDTH{rd_ptr_q == PTR_W'(i)}} & mem[i];
      end
    end
  end

  assign count_o = count_q;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, DEPTH >= 1 && WIDTH >= 1 && RESET_W < WIDTH)
  if ((DEPTH & (DEPTH + 1)) != 0) begin : g_count_check
    `CSW_ASSERT(CountInRange, count_q <= FULL_COUNT)
  end
  if (!PTR_DENSE) begin : g_ptr_check
    `CSW_ASSERT(PtrInRange, wr_ptr_q <= LAST_PTR && rd_ptr_q <= LAST_PTR)
  end
  `CSW_ASSERT(NoOverflow, push |-> count_q < FULL_COUNT)
  `CSW_ASSERT(NoUnderflow, pop |-> count_q != '0)
  `CSW_ASSERT(HandshakeKnown, !$isunknown({valid_i, ready_i}))
  `CSW_ASSERT(OutValidHeld, valid_o && !ready_i |=> valid_o)
  `CSW_ASSERT(OutDataStable, valid_o && !ready_i |=> $stable(data_o))
  `CSW_ASSERT(OutDataKnown, valid_o |-> !$isunknown(data_o))

endmodule
