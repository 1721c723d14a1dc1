// Copy of the route table kept beside one reader
//
// The register block broadcasts every table write from a register, and each
// ingress and slice keeps its own copy, so that no route lookup reads an array
// across the die. All copies take a write in the same cycle. A copy keeps only
// what routing reads: per candidate a usable bit (valid and below NUM_PORTS)
// and the port number in as many bits as NUM_PORTS needs.
`include "csw_assert.svh"

module csw_route_table
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     we_i,
    input  logic         [$clog2(ROUTE_ENTRIES)-1:0] index_i,
    input  route_entry_t                             entry_i,
    output route_entry_t                             route_table_o[ROUTE_ENTRIES]
);

  localparam int unsigned INDEX_W = $clog2(ROUTE_ENTRIES);
  localparam int unsigned KEEP_W = $clog2(NUM_PORTS);

  typedef struct packed {
    logic [ROUTE_CANDS-1:0]             usable;
    logic [ROUTE_CANDS-1:0][KEEP_W-1:0] port;
  } kept_entry_t;

  // Written form
  kept_entry_t write_kept;

  always_comb begin
    for (int unsigned k = 0; k < ROUTE_CANDS; k++) begin
      write_kept.usable[k] = entry_i.valid[k] && 32'(entry_i.cand[k]) < NUM_PORTS;
      write_kept.port[k]   = entry_i.cand[k][KEEP_W-1:0];
    end
  end

  // Entries. Synthesis must not merge the copies of different readers.
  (* dont_touch = "true" *) kept_entry_t entry_q[ROUTE_ENTRIES];

  for (genvar d = 0; d < ROUTE_ENTRIES; d++) begin : g_entry
    localparam logic [INDEX_W-1:0] INDEX = INDEX_W'(d);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q[d] <= '0;
      end else if (we_i && index_i == INDEX) begin
        entry_q[d] <= write_kept;
      end
    end

    always_comb begin
      route_table_o[d] = '0;
      for (int unsigned k = 0; k < ROUTE_CANDS; k++) begin
        route_table_o[d].valid[k] = entry_q[d].usable[k];
        route_table_o[d].cand[k]  = PORT_W'(entry_q[d].port[k]);
      end
    end
  end

  // Checks
  `CSW_ASSERT_INIT(IndexCoversTable, ROUTE_ENTRIES == 2 ** INDEX_W)
  `CSW_ASSERT_INIT(PortsFit, NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && KEEP_W <= PORT_W)
  `CSW_ASSERT(WriteKnown, !$isunknown(we_i))
  `CSW_ASSERT(WriteIndexKnown, we_i |-> !$isunknown(index_i))

endmodule
