// Snoop multicast engine of one slice
//
// A load sets one pending bit per (target agent, tracker entry) and stores
// the snoop in a RAM. Each cycle we pick, round robin, an agent that has a
// pending bit and whose egress has a free slot in this slice's two-slot
// snoop-copy queue, take that agent's next entry, read the snoop and send the
// copy, so a copy waits only on its own port. We mirror every port's queue
// until the egress reports that the copy left, which lets a cancel mark the
// copies that are still queued, and the egress drops a marked copy.
`include "csw_assert.svh"

module csw_snp_mcast
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 16,
    parameter int unsigned NUM_AGENTS = 16,
    parameter int unsigned ENTRIES    = TRK_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Slice core
    input  mc_load_t      load_i,
    input  mc_cancel_t    cancel_i,

    // Agent table
    input agent_cfg_t [MAX_AGENTS-1:0] agent_cfg_i,

    // Snoop-copy queues of the egresses
    output hdr_t                 copy_hdr_o,
    output logic [NUM_PORTS-1:0] copy_valid_o,
    output logic [          1:0] copy_cancel_o[NUM_PORTS],
    input  logic [NUM_PORTS-1:0] copy_pop_i
);

  localparam int unsigned ENTRY_W = $clog2(ENTRIES);
  localparam int unsigned AGENT_IDX_W = NUM_AGENTS > 1 ? $clog2(NUM_AGENTS) : 1;
  localparam int unsigned SLOTS = 2;
  // Small engines still search at least two groups
  localparam int unsigned GROUP = ENTRIES >= 32 ? 16 : ENTRIES / 2;
  localparam int unsigned LOW_W = $clog2(GROUP);
  localparam int unsigned NUM_GROUPS = ENTRIES / GROUP;
  localparam int unsigned GROUP_W = ENTRY_W - LOW_W;

  // Snoop fields kept per entry
  typedef struct packed {
    opcode_e               opcode;
    logic [NODE_W-1:0]     src_id;
    logic [TXN_W-1:0]      txn_id;
    logic [ADDR_W-1:0]     addr;
    logic [NODE_W-1:0]     orig_id;
    logic [MAX_AGENTS-1:0] agent_mask;
  } snoop_t;

  // Core requests, registered
  mc_load_t load_q;
  mc_cancel_t cancel_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q   <= '0;
      cancel_q <= '0;
    end else begin
      load_q   <= load_i;
      cancel_q <= cancel_i;
    end
  end

  // Column masks of the load and the cancel, decoded before the register
  // because every agent's pending row reads them
  logic [ENTRIES-1:0] load_col_d, load_col;
  logic [ENTRIES-1:0] cancel_col_d, cancel_col;

  always_comb begin
    load_col_d   = '0;
    cancel_col_d = '0;
    if (load_i.valid) begin
      load_col_d[load_i.entry] = 1'b1;
    end
    if (cancel_i.valid) begin
      cancel_col_d[cancel_i.entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_col   <= '0;
      cancel_col <= '0;
    end else begin
      load_col   <= load_col_d;
      cancel_col <= cancel_col_d;
    end
  end

  // Mirror of the egress queues
  logic [SLOTS-1:0] slot_valid_q[NUM_PORTS];
  logic [SLOTS-1:0] slot_cancel_q[NUM_PORTS];
  logic [ENTRY_W-1:0] slot_entry_q[NUM_PORTS][SLOTS];
  logic [NUM_PORTS-1:0] wr_ptr_q;
  logic [NUM_PORTS-1:0] rd_ptr_q;
  logic [NUM_PORTS-1:0] room;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_room
    assign room[p] = !slot_valid_q[p][wr_ptr_q[p]];
  end

  // Agent table, kept here so that the pick starts from local flops. A table
  // write reaches the copies a cycle later. The port of each agent is also
  // kept decoded, so that the room of its port is an AND-OR of flops.
  agent_cfg_t [NUM_AGENTS-1:0] agent_q;
  logic [NUM_AGENTS-1:0] on_port[NUM_PORTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      agent_q <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        on_port[p] <= '0;
      end
    end else begin
      agent_q <= agent_cfg_i[NUM_AGENTS-1:0];
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
          on_port[p][a] <= agent_cfg_i[a].port == PORT_W'(p);
        end
      end
    end
  end

  // Entries of a group above the one given
  function automatic logic [GROUP-1:0] above(logic [LOW_W-1:0] low);
    return (GROUP'('1) << 1) << low;
  endfunction

  // Agent pick
  logic [ENTRIES-1:0] pending_q[NUM_AGENTS];
  logic [ENTRY_W-1:0] next_q[NUM_AGENTS];
  logic [NUM_AGENTS-1:0] next_valid_q;
  logic [NUM_AGENTS-1:0] agent_req;
  logic [NUM_AGENTS-1:0] next_cancelled;
  logic [NUM_AGENTS-1:0] agent_gnt;
  logic [AGENT_IDX_W-1:0] pick_agent;
  logic pick;
  logic [ENTRY_W-1:0] pick_entry;
  logic pick_cancelled;
  logic [PORT_W-1:0] pick_port;

  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent_req
    logic [NUM_PORTS-1:0] port_col;

    for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
      assign port_col[p] = on_port[p][a];
    end

    assign agent_req[a] = next_valid_q[a] && agent_q[a].valid && (room & port_col) != '0;
    assign next_cancelled[a] = cancel_q.valid && cancel_q.entry == next_q[a];
  end

  csw_rr_arb #(
      .N(NUM_AGENTS)
  ) u_agent_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (agent_req),
      .update_i(pick),
      .gnt_o   (agent_gnt),
      .idx_o   (pick_agent),
      .any_o   (pick)
  );

  assign pick_entry = next_q[pick_agent];
  assign pick_cancelled = (agent_gnt & next_cancelled) != '0;
  assign pick_port  = agent_q[pick_agent].port;

  // Pending bits and the next entry of each agent. The next entry is found a
  // cycle ahead among the agent's pending bits other than the current one,
  // round robin from the current one, so a pick only has to move to it. The
  // search runs over groups of 16 entries and then within the chosen group,
  // which costs far less than a flat round robin over all the entries. A
  // load's own bit is left out of the search and becomes the next entry only
  // when the search finds none, which keeps the load's wide fan-out off the
  // search path.
  for (genvar a = 0; a < NUM_AGENTS; a++) begin : g_agent
    logic [ENTRIES-1:0] current;
    logic [ENTRIES-1:0] others;
    logic [NUM_GROUPS-1:0][GROUP-1:0] group_bits;
    logic [2**GROUP_W-1:0][GROUP-1:0] group_pad;
    logic [GROUP_W-1:0] ptr_group;
    logic [GROUP-1:0] low_after;
    logic [GROUP-1:0] low_after_d;
    logic [ENTRY_W-1:0] next_d;
    logic [GROUP-1:0] ptr_bits;
    logic [NUM_GROUPS-1:0] group_any;
    logic [LOW_W-1:0] group_first[2**GROUP_W];
    logic [LOW_W-1:0] after_first;
    logic unused_after_any;
    logic [NUM_GROUPS-1:0] req_after;
    logic [NUM_GROUPS-1:0] req_wrap;
    logic [2*NUM_GROUPS-1:0] unused_group_gnt;
    logic [$clog2(2*NUM_GROUPS)-1:0] group_idx;
    logic wrapped;
    logic [GROUP_W-1:0] next_group;
    logic [LOW_W-1:0] next_low;
    logic others_any;
    logic [ENTRY_W-1:0] others_next;
    logic current_kept;
    logic picked;
    logic [ENTRIES-1:0] pending_d;

    always_comb begin
      current = '0;
      if (next_valid_q[a]) begin
        current[next_q[a]] = 1'b1;
      end
    end

    // The current entry is left out by searching its own group only above
    // it, or from its start when the first entry there is not the current one
    assign others = pending_q[a] & ~cancel_col;
    assign group_bits = others;
    assign ptr_group = next_q[a][ENTRY_W-1:LOW_W];

    always_comb begin
      group_pad = '0;
      group_pad[NUM_GROUPS-1:0] = group_bits;
    end

    assign ptr_bits = group_pad[ptr_group];

    // Next entry
    assign next_d = others_any ? others_next : ENTRY_W'(load_q.entry);

    // First entry of every group, and above and below the current one
    for (genvar g = 0; g < 2 ** GROUP_W; g++) begin : g_first
      if (g < NUM_GROUPS) begin : g_real
        logic [GROUP-1:0] unused_gnt;

        csw_prio_arb #(
            .N(GROUP)
        ) u_first (
            .req_i(group_bits[g]),
            .gnt_o(unused_gnt),
            .idx_o(group_first[g]),
            .any_o(group_any[g])
        );
      end else begin : g_pad
        assign group_first[g] = '0;
      end
    end

    logic [GROUP-1:0] unused_after_gnt;

    // Needed only at the last mux, so the group pick does not wait for it
    csw_prio_arb #(
        .N(GROUP)
    ) u_after (
        .req_i(ptr_bits & low_after),
        .gnt_o(unused_after_gnt),
        .idx_o(after_first),
        .any_o(unused_after_any)
    );

    // Groups after the current entry first, then all groups from the start
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      logic later;
      logic same;

      if (g == 0) begin : g_first_group
        assign later = 1'b0;
      end else begin : g_rest
        assign later = GROUP_W'(g) > ptr_group;
      end
      assign same = GROUP_W'(g) == ptr_group;
      assign req_after[g] = later ? group_any[g] : (same && (group_bits[g] & low_after) != '0);
      assign req_wrap[g] = group_any[g] && !(same && group_first[g] == next_q[a][LOW_W-1:0]);
    end

    csw_prio_arb #(
        .N(2 * NUM_GROUPS)
    ) u_group (
        .req_i({req_wrap, req_after}),
        .gnt_o(unused_group_gnt),
        .idx_o(group_idx),
        .any_o(others_any)
    );

    assign wrapped = 32'(group_idx) >= NUM_GROUPS;
    assign next_group = wrapped ? GROUP_W'(32'(group_idx) - NUM_GROUPS) : GROUP_W'(group_idx);
    assign next_low = (wrapped || next_group != ptr_group) ? group_first[next_group] : after_first;
    assign others_next = {next_group, next_low};

    // The entries above the current one in its group are kept decoded
    // beside it, because every group's search starts from them. They are
    // decoded from every candidate in parallel with the search and selected
    // like the entry itself, so no compare follows the last mux.
    logic [GROUP-1:0] first_above[2**GROUP_W];

    for (genvar g = 0; g < 2 ** GROUP_W; g++) begin : g_first_above
      if (g < NUM_GROUPS) begin : g_real
        assign first_above[g][0] = 1'b0;
        for (genvar i = 1; i < GROUP; i++) begin : g_bit
          assign first_above[g][i] = |group_bits[g][i-1:0];
        end
      end else begin : g_pad
        assign first_above[g] = '0;
      end
    end

    assign low_after_d = !others_any ? above(load_q.entry[LOW_W-1:0]) :
        (wrapped || next_group != ptr_group) ? first_above[next_group] : above(after_first);

    assign picked = pick && agent_gnt[a];
    assign current_kept = next_valid_q[a] && !next_cancelled[a] && !picked;
    assign pending_d = (pending_q[a] & ~(picked ? current : '0) & ~cancel_col) |
        (load_q.targets[a] ? load_col : '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pending_q[a]    <= '0;
        next_q[a]       <= '0;
        next_valid_q[a] <= 1'b0;
        low_after       <= '1;
        low_after[0]    <= 1'b0;
      end else begin
        pending_q[a] <= pending_d;
        if (!current_kept) begin
          next_q[a]       <= next_d;
          next_valid_q[a] <= others_any || (load_q.valid && load_q.targets[a]);
          low_after       <= low_after_d;
        end
      end
    end

    // Padded for the checks, so that no index passes the end
    logic [2**ENTRY_W-1:0] pending_wide;

    always_comb begin
      pending_wide = '0;
      pending_wide[ENTRIES-1:0] = pending_q[a];
    end

    `CSW_ASSERT(NextIsPending, next_valid_q[a] |-> pending_wide[next_q[a]])
    `CSW_ASSERT(AfterMatchesNext, low_after == ((GROUP'('1) << 1) << next_q[a][LOW_W-1:0]))
    `CSW_ASSERT(NextWhenPending, pending_q[a] != '0 |-> next_valid_q[a])
    `CSW_ASSERT(LoadOnIdle, load_q.valid && load_q.targets[a] |-> !pending_wide[load_q.entry])
  end

  if (NUM_AGENTS < MAX_AGENTS) begin : g_unused_targets
    logic unused_targets;
    assign unused_targets = ^{load_q.targets[MAX_AGENTS-1:NUM_AGENTS],
                              agent_cfg_i[MAX_AGENTS-1:NUM_AGENTS]};
  end

  // Snoop store
  snoop_t store_in;
  logic [$bits(snoop_t)-1:0] store_out;

  assign store_in.opcode     = load_q.hdr.opcode;
  assign store_in.src_id     = load_q.hdr.src_id;
  assign store_in.txn_id     = load_q.hdr.txn_id;
  assign store_in.addr       = load_q.hdr.addr;
  assign store_in.orig_id    = load_q.hdr.orig_id;
  assign store_in.agent_mask = load_q.hdr.agent_mask;

  // The store is a power of two deep, which takes the same macros as the
  // entry count and keeps a random start state's addresses in range.
  csw_ram_1r1w #(
      .DEPTH(2 ** ENTRY_W),
      .WIDTH($bits(snoop_t))
  ) u_store (
      .clk_i  (clk_i),
      .we_i   (load_q.valid),
      .waddr_i(ENTRY_W'(load_q.entry)),
      .wdata_i(store_in),
      .re_i   (pick),
      .raddr_i(pick_entry),
      .rdata_o(store_out)
  );

  // Read stage
  logic read_valid_q;
  logic [PORT_W-1:0] read_port_q;
  logic [NODE_W-1:0] read_node_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_port_q  <= '0;
      read_node_q  <= '0;
    end else begin
      read_valid_q <= pick;
      if (pick) begin
        read_port_q <= pick_port;
        read_node_q <= agent_q[pick_agent].node;
      end
    end
  end

  // Copy register, one header for all ports
  snoop_t store_word;
  hdr_t copy_hdr_d, copy_hdr_q;
  logic [NUM_PORTS-1:0] copy_valid_q;

  assign store_word = snoop_t'(store_out);

  always_comb begin
    copy_hdr_d            = '0;
    copy_hdr_d.opcode     = store_word.opcode;
    copy_hdr_d.dst_id     = read_node_q;
    copy_hdr_d.src_id     = store_word.src_id;
    copy_hdr_d.txn_id     = store_word.txn_id;
    copy_hdr_d.addr       = store_word.addr;
    copy_hdr_d.orig_id    = store_word.orig_id;
    copy_hdr_d.agent_mask = store_word.agent_mask;
    copy_hdr_d.mcast      = 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_valid_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        copy_valid_q[p] <= read_valid_q && read_port_q == PORT_W'(p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      copy_hdr_q <= copy_hdr_d;
    end
  end

  assign copy_hdr_o   = copy_hdr_q;
  assign copy_valid_o = copy_valid_q;

  // Mirror update. A slot is taken at the pick and freed when the egress
  // reports the copy gone. A cancel marks the entry's slots, and from the
  // next cycle the egress drops a marked copy instead of sending it. The core
  // may load the entry again a cycle after the cancel reaches us, and the new
  // copies take other slots.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_mirror
    logic reserve;
    logic [SLOTS-1:0] take;
    logic [SLOTS-1:0] free;
    logic [SLOTS-1:0] valid_d;
    logic [SLOTS-1:0] cancel_d;

    assign reserve = (agent_gnt & on_port[p]) != '0;

    always_comb begin
      take = '0;
      free = '0;
      take[wr_ptr_q[p]] = reserve;
      free[rd_ptr_q[p]] = copy_pop_i[p];
      valid_d = (slot_valid_q[p] & ~free) | take;
      cancel_d = slot_cancel_q[p] & ~free;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (cancel_q.valid && slot_valid_q[p][slot] && !free[slot] &&
            slot_entry_q[p][slot] == cancel_q.entry) begin
          cancel_d[slot] = 1'b1;
        end
      end
      // A copy picked in the cycle of its entry's cancel starts out cancelled
      if (reserve && pick_cancelled) begin
        cancel_d[wr_ptr_q[p]] = 1'b1;
      end else if (reserve) begin
        cancel_d[wr_ptr_q[p]] = 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q[p]  <= '0;
        slot_cancel_q[p] <= '0;
        wr_ptr_q[p]      <= 1'b0;
        rd_ptr_q[p]      <= 1'b0;
      end else begin
        slot_valid_q[p]  <= valid_d;
        slot_cancel_q[p] <= cancel_d;
        if (reserve) begin
          wr_ptr_q[p] <= !wr_ptr_q[p];
        end
        if (copy_pop_i[p]) begin
          rd_ptr_q[p] <= !rd_ptr_q[p];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (reserve) begin
        slot_entry_q[p][wr_ptr_q[p]] <= pick_entry;
      end
    end

    assign copy_cancel_o[p] = slot_cancel_q[p];

    `CSW_ASSERT(PopFromMirror, copy_pop_i[p] |-> slot_valid_q[p][rd_ptr_q[p]])
    `CSW_ASSERT(ReserveHasRoom, reserve |-> room[p])
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && ENTRIES % GROUP == 0 &&
                   GROUP >= 2 && GROUP == 2 ** LOW_W && ENTRIES <= 2 ** TRK_IDX_W &&
                   NUM_AGENTS >= 1 && NUM_AGENTS <= MAX_AGENTS)
  `CSW_ASSERT(LoadEntryInRange, load_i.valid |-> 32'(load_i.entry) < ENTRIES)
  `CSW_ASSERT(CancelEntryInRange, cancel_i.valid |-> 32'(cancel_i.entry) < ENTRIES)
  `CSW_ASSERT(LoadSnoopClass, load_i.valid |-> opcode_class(load_i.hdr.opcode) == CLS_SNP)
  `CSW_ASSERT(PickedPortInRange, pick |-> 32'(pick_port) < NUM_PORTS)
  `CSW_ASSERT(PickNotLoaded, !(pick && load_q.valid && pick_entry == load_q.entry))
  `CSW_ASSERT(OneCopyPerCycle, $onehot0(copy_valid_q))

endmodule
