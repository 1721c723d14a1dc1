// Checks of the snoop multicast engine that the proofs and the simulator share
//
// We keep the copies owed per (agent, entry): set by a load for each target,
// cleared by the copy's pick or the entry's cancel. A copy is picked only
// while owed, so no agent gets two copies of one load or a copy it was not
// sent, and it leaves on its agent's port two cycles later. An agent that owes
// copies and whose port has room is picked within NUM_AGENTS cycles, however
// full the other ports are. In the cycle after a cancel every queued copy of
// the entry is marked, so the egress drops it.
module csw_snp_mcast_props
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS  = 16,
    parameter  int unsigned NUM_AGENTS = 16,
    parameter  int unsigned ENTRIES    = TRK_ENTRIES,
    localparam int unsigned ENTRY_W    = $clog2(ENTRIES),
    localparam int unsigned SLOTS      = 2,
    localparam int unsigned WAIT_W     = $clog2(NUM_AGENTS + 1)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input mc_load_t                              load_q,
    input mc_cancel_t                            cancel_q,
    input agent_cfg_t [NUM_AGENTS-1:0]           agent_q,
    input logic                                  pick,
    input logic       [NUM_AGENTS-1:0]           agent_gnt,
    input logic       [   ENTRY_W-1:0]           pick_entry,
    input logic       [    PORT_W-1:0]           pick_port,
    input logic       [ NUM_PORTS-1:0]           room,
    input logic       [   ENTRIES-1:0]           pending_q    [NUM_AGENTS],
    input logic       [     SLOTS-1:0]           slot_valid_q [ NUM_PORTS],
    input logic       [     SLOTS-1:0]           slot_cancel_q[ NUM_PORTS],
    input logic       [   ENTRY_W-1:0]           slot_entry_q [ NUM_PORTS][SLOTS],
    input logic       [ NUM_PORTS-1:0]           copy_valid_o
);

  // Copies owed
  logic [ENTRIES-1:0] owed_q[NUM_AGENTS];
  logic [ENTRIES-1:0] load_col, cancel_col, pick_col;

  always_comb begin
    load_col   = '0;
    cancel_col = '0;
    pick_col   = '0;
    if (load_q.valid && 32'(load_q.entry) < ENTRIES) begin
      load_col[load_q.entry] = 1'b1;
    end
    if (cancel_q.valid && 32'(cancel_q.entry) < ENTRIES) begin
      cancel_col[cancel_q.entry] = 1'b1;
    end
    if (pick && 32'(pick_entry) < ENTRIES) begin
      pick_col[pick_entry] = 1'b1;
    end
  end

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
    logic picked;
    logic loaded;
    logic owes;
    logic has_room;
    logic [WAIT_W-1:0] waited_q;

    assign picked = pick && agent_gnt[a];
    assign loaded = load_q.valid && load_q.targets[a];
    assign owes = owed_q[a] != '0;
    assign has_room = agent_q[a].valid && 32'(agent_q[a].port) < NUM_PORTS && room[agent_q[a].port];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owed_q[a] <= '0;
        waited_q  <= '0;
      end else begin
        owed_q[a] <= (owed_q[a] & ~(picked ? pick_col : '0) & ~cancel_col) | (loaded ? load_col : '0);
        if (!owes || !has_room || picked) begin
          waited_q <= '0;
        end else if (waited_q != WAIT_W'(NUM_AGENTS)) begin
          waited_q <= waited_q + 1'b1;
        end
      end
    end

    CopyOwed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !picked || (owed_q[a] & pick_col) != '0);
    PendingIsOwed :
    assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q[a] == owed_q[a]);
    OwnPortOnly :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q < WAIT_W'(NUM_AGENTS));

    // The core loads an entry only once its earlier copies are picked or
    // cancelled
`ifdef FORMAL
    LoadOnIdle :
    assume property (@(posedge clk_i) disable iff (!rst_ni) !loaded || (owed_q[a] & load_col) == '0);
`else
    LoadOnIdle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !loaded || (owed_q[a] & load_col) == '0);
`endif
  end

  // A picked copy reaches its port's queue two cycles later
  logic [1:0] pick_q;
  logic [PORT_W-1:0] pick_port_q[2];
  logic [NUM_PORTS-1:0] copy_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q <= '0;
      pick_port_q <= '{default: '0};
    end else begin
      pick_q <= {pick_q[0], pick};
      pick_port_q[0] <= pick_port;
      pick_port_q[1] <= pick_port_q[0];
    end
  end

  always_comb begin
    copy_expected = '0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      copy_expected[p] = pick_q[1] && pick_port_q[1] == PORT_W'(p);
    end
  end

  CopyOnPickedPort :
  assert property (@(posedge clk_i) disable iff (!rst_ni) copy_valid_o == copy_expected);

  // The cancel of the cycle before has marked every queued copy of its entry
  mc_cancel_t cancel_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_prev_q <= '0;
    end else begin
      cancel_prev_q <= cancel_q;
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    for (genvar s = 0; s < SLOTS; s++) begin : g_slot
      CancelMarksQueued :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(cancel_prev_q.valid && slot_valid_q[p][s] && !slot_cancel_q[p][s] &&
            slot_entry_q[p][s] == cancel_prev_q.entry));
    end
  end

endmodule
