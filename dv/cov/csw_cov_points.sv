// Cover points of the requirements' corner cases, bound into the switch in
// the coverage builds only. Verilator counts each cover property in its user
// coverage, which make coverage reads back.
`include "csw_assert.svh"

// Lookup of an agent that is still owed a back-invalidation on the same line
module csw_cov_slice
  import csw_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input slice_op_t        op_i,
    input logic             agent_ok_i,
    input logic [AGENT_W-1:0] agent_i,
    input logic             tgt_found_i,
    input trk_entry_t       tgt_entry_i
);

  logic own_victim;

  assign own_victim = op_i.valid && op_i.kind == SOP_LOOKUP && agent_ok_i && tgt_found_i &&
      tgt_entry_i.kind == TRK_BI && tgt_entry_i.waiting[agent_i];

  `CSW_COVER(CapacityEvictionOwnSharer, own_victim)

endmodule

// Route-table entry of a live ordering domain changes under it
module csw_cov_order
  import csw_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input route_entry_t             route_table_i[ROUTE_ENTRIES],
    input logic [ORDER_ENTRIES-1:0] live_i,
    input logic [       NODE_W-1:0] dst_i        [ORDER_ENTRIES]
);

  localparam int unsigned INDEX_W = $clog2(ROUTE_ENTRIES);

  route_entry_t route_q[ORDER_ENTRIES];
  logic [NODE_W-1:0] dst_q[ORDER_ENTRIES];
  logic [ORDER_ENTRIES-1:0] live_q;
  logic [ORDER_ENTRIES-1:0] moved;

  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        route_q[e] <= '0;
        dst_q[e]   <= '0;
        live_q[e]  <= 1'b0;
      end else begin
        route_q[e] <= route_table_i[dst_i[e][INDEX_W-1:0]];
        dst_q[e]   <= dst_i[e];
        live_q[e]  <= live_i[e];
      end
    end

    assign moved[e] = live_i[e] && live_q[e] && dst_q[e] == dst_i[e] &&
        route_table_i[dst_i[e][INDEX_W-1:0]] != route_q[e];
  end

  `CSW_COVER(RouteWriteHitsPinnedDomain, moved != '0)

endmodule

// Response-class back-invalidate answer taken while the link partner holds
// no credit that a request could use
module csw_cov_ingress
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               taken_i,
    input side_t              side_i,
    input hdr_t               hdr_i,
    input logic [NUM_VCS-1:0] held_ded_i,
    input logic               held_gen_i
);

  logic request_full;

  assign request_full = held_ded_i[VCS_PER_CLASS-1:0] == '0 && !held_gen_i;

  `CSW_COVER(BackInvalidateWithRequestsFull,
             taken_i && side_i.cls == CLS_RSP && hdr_i.opcode == OP_BI_RSP && request_full)

endmodule

// Fence set on a middle element that still holds flits
module csw_cov_fab (
    input logic clk_i,
    input logic rst_ni,
    input logic fenced_busy_i
);

  `CSW_COVER(FenceMiddleWithFlits, fenced_busy_i)

endmodule

// Snoop copy sent while another copy of the same snoop waits on a port whose
// copy queue is full
module csw_cov_mcast
  import csw_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 16,
    localparam int unsigned AGENT_IDX_W = NUM_AGENTS > 1 ? $clog2(NUM_AGENTS) : 1
) (
    input logic                              clk_i,
    input logic                              rst_ni,
    input agent_cfg_t [NUM_AGENTS-1:0]       agent_i,
    input logic       [NUM_AGENTS-1:0]       next_valid_i,
    input logic       [ TRK_IDX_W-1:0]       next_i      [NUM_AGENTS],
    input logic       [ MAX_PORTS-1:0]       room_i,
    input logic                              pick_i,
    input logic       [AGENT_IDX_W-1:0]      pick_agent_i,
    input logic       [ TRK_IDX_W-1:0]       pick_entry_i
);

  logic [NUM_AGENTS-1:0] stalled_sibling;

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
    assign stalled_sibling[a] = next_valid_i[a] && agent_i[a].valid &&
        !room_i[agent_i[a].port] && next_i[a] == pick_entry_i &&
        pick_agent_i != AGENT_IDX_W'(a);
  end

  `CSW_COVER(SnoopCopyWaitsOnZeroCredit, pick_i && stalled_sibling != '0)

endmodule

bind csw_slice_core csw_cov_slice u_cov_slice (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .op_i       (s4_q),
    .agent_ok_i (s4_agent_ok_q),
    .agent_i    (s4_agent_q),
    .tgt_found_i(s4_tgt_found_q),
    .tgt_entry_i(s4_tgt_entry_q)
);

bind csw_order_route csw_cov_order u_cov_order (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .route_table_i(route_table_i),
    .live_i       (u_order.live),
    .dst_i        (u_order.dst_q)
);

bind csw_ingress csw_cov_ingress #(
    .VCS_PER_CLASS(VCS_PER_CLASS)
) u_cov_ingress (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .taken_i   (crd_ok),
    .side_i    (rx_side_q),
    .hdr_i     (hdr),
    .held_ded_i(u_credit.held_ded_q),
    .held_gen_i(u_credit.held_gen_q != '0)
);

bind csw_fab csw_cov_fab u_cov_fab (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fenced_busy_i((fence_i[NUM_ELEMS-1:0] & ~fence_q & ~middle_empty) != '0)
);

bind csw_snp_mcast csw_cov_mcast #(
    .NUM_AGENTS(NUM_AGENTS)
) u_cov_mcast (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .agent_i     (agent_q),
    .next_valid_i(next_valid_q),
    .next_i      (next_q),
    .room_i      (room_wide),
    .pick_i      (pick),
    .pick_agent_i(pick_agent),
    .pick_entry_i(pick_entry)
);
