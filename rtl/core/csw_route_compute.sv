// Egress pick for one message from its route-table entry
//
// The entry, read by the caller, gives four candidate ports. An ordered
// message takes the first valid one. Any other message takes the valid
// candidate whose egress publishes the most credit for its class, ties to
// the lower candidate index.
// Only the four candidates are compared, so the depth does not grow with the
// port count beyond the credit mux.
`include "csw_assert.svh"

module csw_route_compute
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16
) (
    input  route_entry_t              entry_i,
    input  cls_e                      cls_i,
    input  logic                      ordered_i,
    input  logic         [       5:0] egr_credit_i[NUM_PORTS][NUM_CLASSES],
    output logic         [PORT_W-1:0] port_o,
    output logic                      unroutable_o
);

  localparam int unsigned CRD_W = 6;
  localparam int unsigned KEY_W = CRD_W + 1;
  localparam int unsigned CAND_W = $clog2(ROUTE_CANDS);

  route_entry_t entry;
  logic [ROUTE_CANDS-1:0] cand_ok;
  logic [ROUTE_CANDS-1:0][KEY_W-1:0] key;

  assign entry = entry_i;

  // Candidate check and credit key
  for (genvar i = 0; i < ROUTE_CANDS; i++) begin : g_cand
    logic [CRD_W-1:0] credit;
    assign cand_ok[i] = entry.valid[i] && (32'(entry.cand[i]) < NUM_PORTS);
    always_comb begin
      credit = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (entry.cand[i] == PORT_W'(p)) begin
          credit = egr_credit_i[p][cls_i];
        end
      end
    end
    assign key[i] = {cand_ok[i], credit};
  end

  // First valid candidate
  logic [CAND_W-1:0] first_idx;
  always_comb begin
    first_idx = '0;
    for (int i = ROUTE_CANDS - 1; i >= 0; i--) begin
      if (cand_ok[i]) begin
        first_idx = CAND_W'(i);
      end
    end
  end

  // Most credit, every pair compared at once with ties to the lower index.
  // The winner beats each lower candidate and at least matches each higher
  // one, so exactly one candidate wins.
  logic [ROUTE_CANDS-1:0] wins;
  logic [CAND_W-1:0] best_idx;

  always_comb begin
    for (int i = 0; i < ROUTE_CANDS; i++) begin
      wins[i] = 1'b1;
      for (int j = 0; j < ROUTE_CANDS; j++) begin
        if (j < i) begin
          wins[i] &= key[i] > key[j];
        end else if (j > i) begin
          wins[i] &= key[i] >= key[j];
        end
      end
    end
    best_idx = '0;
    for (int i = 0; i < ROUTE_CANDS; i++) begin
      best_idx |= wins[i] ? CAND_W'(i) : '0;
    end
  end

  logic honour_order;
  assign honour_order = ordered_i && (cls_i == CLS_REQ || cls_i == CLS_DAT);

  assign port_o = entry.cand[honour_order?first_idx : best_idx];
  assign unroutable_o = (cand_ok == '0);

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && ROUTE_CANDS == 4)

endmodule
