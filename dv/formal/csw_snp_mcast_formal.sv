// Proof wrapper of csw_snp_mcast: free loads, cancels, agent table and
// egress pops, reset in the first cycle and whenever the inputs ask for it
module csw_snp_mcast_formal
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 2,
    parameter int unsigned NUM_AGENTS = 2,
    parameter int unsigned ENTRIES    = 4
) (
    input logic                             clk_i,
    input logic                             reset_i,
    input mc_load_t                         load_i,
    input mc_cancel_t                       cancel_i,
    input agent_cfg_t [NUM_AGENTS-1:0]      agent_cfg_i,
    input logic       [ NUM_PORTS-1:0]      copy_pop_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // Agent table padded to the full width
  agent_cfg_t [MAX_AGENTS-1:0] agent_cfg;

  always_comb begin
    agent_cfg = '0;
    agent_cfg[NUM_AGENTS-1:0] = agent_cfg_i;
  end

  hdr_t copy_hdr;
  logic [NUM_PORTS-1:0] copy_valid;
  logic [1:0] copy_cancel[NUM_PORTS];

  csw_snp_mcast #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_AGENTS(NUM_AGENTS),
      .ENTRIES   (ENTRIES)
  ) u_mcast (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .load_i       (load_i),
      .cancel_i     (cancel_i),
      .agent_cfg_i  (agent_cfg),
      .copy_hdr_o   (copy_hdr),
      .copy_valid_o (copy_valid),
      .copy_cancel_o(copy_cancel),
      .copy_pop_i   (copy_pop_i)
  );

  csw_snp_mcast_props #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_AGENTS(NUM_AGENTS),
      .ENTRIES   (ENTRIES)
  ) u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .load_q       (u_mcast.load_q),
      .cancel_q     (u_mcast.cancel_q),
      .agent_q      (u_mcast.agent_q),
      .pick         (u_mcast.pick),
      .agent_gnt    (u_mcast.agent_gnt),
      .pick_entry   (u_mcast.pick_entry),
      .pick_port    (u_mcast.pick_port),
      .room         (u_mcast.room),
      .pending_q    (u_mcast.pending_q),
      .slot_valid_q (u_mcast.slot_valid_q),
      .slot_cancel_q(u_mcast.slot_cancel_q),
      .slot_entry_q (u_mcast.slot_entry_q),
      .copy_valid_o (copy_valid)
  );

  // Entries in range, agents on real ports, and the egress pops only a copy
  // it holds
  logic [NUM_AGENTS-1:0] port_ok;
  logic [NUM_PORTS-1:0] pop_ok;

  always_comb begin
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      port_ok[a] = 32'(agent_cfg_i[a].port) < NUM_PORTS;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      pop_ok[p] = !copy_pop_i[p] || u_mcast.slot_valid_q[p][u_mcast.rd_ptr_q[p]];
    end
  end

  always_comb begin
    if (rst_n) begin
      LoadInRange : assume (!load_i.valid || 32'(load_i.entry) < ENTRIES);
      CancelInRange : assume (!cancel_i.valid || 32'(cancel_i.entry) < ENTRIES);
      AgentPorts : assume (&port_ok);
      PopHeld : assume (&pop_ok);
    end
  end

  // A copy is sent on its agent's port, and a picked agent's port has room
  logic picked_port_ok;

  assign picked_port_ok = !u_mcast.pick ||
      (u_mcast.pick_port == u_mcast.agent_q[u_mcast.pick_agent].port &&
       u_mcast.room[u_mcast.pick_port[$clog2(NUM_PORTS)-1:0]]);

  always_comb begin
    if (rst_n) begin
      PickOnOwnPort : assert (picked_port_ok);
    end
  end

  logic unused;
  assign unused = ^{copy_hdr, copy_cancel[0]};

endmodule
