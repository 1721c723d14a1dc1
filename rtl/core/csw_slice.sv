// Coherence slice: filter pipeline and tracker, snoop multicast, responses
//
// The core runs the slice operations, and hands each snoop with its targets
// to the multicast engine, which sends the copies into the egress snoop-copy
// queues. A response the core generates is routed here by its dst_id, to the
// first valid candidate of the route table, and waits in one register until
// that egress's response queue takes it.
`include "csw_assert.svh"

module csw_slice
  import csw_pkg::*;
#(
    parameter int unsigned SLICE      = 0,
    parameter int unsigned NUM_PORTS  = 16,
    parameter int unsigned FLIT_W     = 512,
    parameter int unsigned SF_ENTRIES = 131072,
    parameter int unsigned NUM_AGENTS = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Operations
    input  coh_op_t    upd_op_i,
    output logic       upd_ready_o,
    input  coh_op_t    snp_op_i,
    output logic       snp_ready_o,
    input  coh_op_t    lkp_op_i,
    output logic       lkp_ready_o,
    output slice_rel_t rel_o,
    input  logic       rel_ready_i,

    // Configuration and status
    input  agent_cfg_t   [MAX_AGENTS-1:0] agent_cfg_i,
    input  logic                          route_we_i,
    input  logic         [    NODE_W-1:0] route_index_i,
    input  route_entry_t                  route_entry_i,
    input  logic                          sf_bcast_i,
    input  logic                          sf_init_i,
    output logic                          sf_init_done_o,
    output logic                          sf_uncorr_o,
    output logic                          sf_bi_timeout_o,
    input  logic         [          15:0] trk_timeout_i,
    output err_evt_t                      err_evt_o,

    // Snoop-copy queues of the egresses
    output hdr_t                 copy_hdr_o,
    output logic [NUM_PORTS-1:0] copy_valid_o,
    output logic [          1:0] copy_cancel_o[NUM_PORTS],
    input  logic [NUM_PORTS-1:0] copy_pop_i,

    // Response queues of the egresses
    output gen_msg_t                 rsp_msg_o,
    output logic     [NUM_PORTS-1:0] rsp_valid_o,
    input  logic     [NUM_PORTS-1:0] rsp_ready_i
);

  // Core
  mc_load_t mc_load;
  mc_cancel_t mc_cancel;
  gen_msg_t gen;
  logic gen_ready;

  csw_slice_core #(
      .SLICE     (SLICE),
      .FLIT_W    (FLIT_W),
      .SF_ENTRIES(SF_ENTRIES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_core (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .upd_op_i       (upd_op_i),
      .upd_ready_o    (upd_ready_o),
      .snp_op_i       (snp_op_i),
      .snp_ready_o    (snp_ready_o),
      .lkp_op_i       (lkp_op_i),
      .lkp_ready_o    (lkp_ready_o),
      .agent_cfg_i    (agent_cfg_i),
      .sf_bcast_i     (sf_bcast_i),
      .sf_init_i      (sf_init_i),
      .sf_init_done_o (sf_init_done_o),
      .sf_uncorr_o    (sf_uncorr_o),
      .sf_bi_timeout_o(sf_bi_timeout_o),
      .trk_timeout_i  (trk_timeout_i),
      .err_evt_o      (err_evt_o),
      .rel_o          (rel_o),
      .rel_ready_i    (rel_ready_i),
      .mc_load_o      (mc_load),
      .mc_cancel_o    (mc_cancel),
      .gen_o          (gen),
      .gen_ready_i    (gen_ready)
  );

  // Multicast engine
  csw_snp_mcast #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_mcast (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_i       (mc_load),
      .cancel_i     (mc_cancel),
      .agent_cfg_i  (agent_cfg_i),
      .copy_hdr_o   (copy_hdr_o),
      .copy_valid_o (copy_valid_o),
      .copy_cancel_o(copy_cancel_o),
      .copy_pop_i   (copy_pop_i)
  );

  // Route-table copy, written by the register block's broadcast
  route_entry_t route_table[ROUTE_ENTRIES];

  csw_route_table #(
      .NUM_PORTS(NUM_PORTS)
  ) u_route_table (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .we_i         (route_we_i),
      .index_i      (route_index_i),
      .entry_i      (route_entry_i),
      .route_table_o(route_table)
  );

  // Response route, first valid candidate of the destination
  route_entry_t route;
  logic [ROUTE_CANDS-1:0] cand_ok;
  logic route_ok;
  logic [PORT_W-1:0] route_port;

  assign route = route_table[gen.hdr.dst_id];

  always_comb begin
    route_port = '0;
    for (int k = ROUTE_CANDS - 1; k >= 0; k--) begin
      cand_ok[k] = route.valid[k] && 32'(route.cand[k]) < NUM_PORTS;
      if (cand_ok[k]) begin
        route_port = route.cand[k];
      end
    end
  end

  assign route_ok = cand_ok != '0;

  // Output register. A response with no route is dropped here.
  gen_msg_t out_msg_q;
  logic [PORT_W-1:0] out_port_q;
  logic out_taken;
  logic [MAX_PORTS-1:0] ready_wide;

  always_comb begin
    ready_wide = '0;
    ready_wide[NUM_PORTS-1:0] = rsp_ready_i;
  end

  assign out_taken = out_msg_q.valid && ready_wide[out_port_q];
  assign gen_ready = !out_msg_q.valid || out_taken;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_msg_q  <= '0;
      out_port_q <= '0;
    end else if (gen_ready) begin
      out_msg_q       <= gen;
      out_msg_q.valid <= gen.valid && route_ok;
      out_port_q      <= route_port;
    end
  end

  assign rsp_msg_o = out_msg_q;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_rsp_valid
    assign rsp_valid_o[p] = out_msg_q.valid && out_port_q == PORT_W'(p);
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, SLICE < NUM_SLICES && NUM_PORTS <= MAX_PORTS)
  `CSW_ASSERT(ResponseHeld, out_msg_q.valid && !out_taken |=> out_msg_q.valid && $stable(out_msg_q))
  `CSW_ASSERT(GenKnown, gen.valid |-> !$isunknown(gen))
  `CSW_COVER(ResponseUnroutable, gen.valid && gen_ready && !route_ok)

endmodule
