// Route table, one entry of candidate egress ports per destination ID
`include "csw_assert.svh"

module csw_route_table
  import csw_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     we_i,
    input  logic         [$clog2(ROUTE_ENTRIES)-1:0] index_i,
    input  route_entry_t                             entry_i,
    output route_entry_t                             route_table_o[ROUTE_ENTRIES]
);

  localparam int unsigned INDEX_W = $clog2(ROUTE_ENTRIES);

  route_entry_t entry_q[ROUTE_ENTRIES];

  // A write is seen by routing from the next cycle
  for (genvar d = 0; d < ROUTE_ENTRIES; d++) begin : g_entry
    localparam logic [INDEX_W-1:0] INDEX = INDEX_W'(d);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[d] <= '0;
      end else if (we_i && index_i == INDEX) begin
        entry_q[d] <= entry_i;
      end
    end

    assign route_table_o[d] = entry_q[d];
  end

  // Checks
  `CSW_ASSERT_INIT(IndexCoversTable, ROUTE_ENTRIES == 2 ** INDEX_W)
  `CSW_ASSERT(WriteKnown, !$isunknown(we_i))
  `CSW_ASSERT(WriteIndexKnown, we_i |-> !$isunknown(index_i))

endmodule
