// Port-to-slice operation network and slice-to-port releases
//
// Every slice has three operation queues (updates, snoops, Lookups), each
// filled by a round-robin arbiter over the ports, so a full Lookup queue never
// holds up the other two. A port offers its Lookups on one output per slice,
// so a slice whose Lookup queue is full holds up no Lookup to another slice.
// Completes made from the egress departures wait in a small queue per port
// and compete for the update queues beside the ports, and a port whose queue
// fills holds its tx until the queue drains. Releases from the slices set a
// bit per (port, generation, slot), and each port takes one of its bits per
// cycle, so releases that meet are never lost.
`include "csw_assert.svh"

module csw_coh_net
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned NUM_AGENTS    = 16,
    parameter int unsigned OP_DEPTH      = 2,
    parameter int unsigned LKP_DEPTH     = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Ports
    input  coh_op_t                  op_i          [NUM_PORTS],
    output logic                     op_ready_o    [NUM_PORTS],
    input  coh_op_t                  op_lkp_i      [NUM_PORTS][NUM_SLICES],
    output logic    [NUM_SLICES-1:0] op_lkp_ready_o[NUM_PORTS],
    input  depart_t           depart_i  [NUM_PORTS],
    output logic              cmp_hold_o[NUM_PORTS],
    output coh_rel_t          rel_o     [NUM_PORTS],

    // Agent table
    input agent_cfg_t [MAX_AGENTS-1:0] agent_cfg_i,

    // Slices
    output coh_op_t                  upd_op_o   [NUM_SLICES],
    input  logic    [NUM_SLICES-1:0] upd_ready_i,
    output coh_op_t                  snp_op_o   [NUM_SLICES],
    input  logic    [NUM_SLICES-1:0] snp_ready_i,
    output coh_op_t                  lkp_op_o   [NUM_SLICES],
    input  logic    [NUM_SLICES-1:0] lkp_ready_i,
    input  slice_rel_t               slice_rel_i[NUM_SLICES],
    output logic    [NUM_SLICES-1:0] slice_rel_ready_o
);

  localparam int unsigned NUM_GROUPS = 3;
  localparam int unsigned GRP_UPD = 0;
  localparam int unsigned GRP_SNP = 1;
  localparam int unsigned GRP_LKP = 2;
  localparam int unsigned OP_W = $bits(coh_op_t);
  localparam int unsigned REL_SLOTS = 2 * IBUF_DEPTH;
  localparam int unsigned REL_IDX_W = IBUF_PTR_W + 1;
  localparam int unsigned REL_LOW = 16;
  localparam int unsigned REL_LOW_W = 4;
  localparam int unsigned REL_GROUPS = REL_SLOTS / REL_LOW;
  localparam int unsigned REL_GROUP_W = REL_IDX_W - REL_LOW_W;

  // A port's tx is held while CMP_HOLD Completes wait. Up to three tails that
  // won tx before the hold took effect still arrive, and so does the tail of
  // every data message that a link down drains, one per data VC, because the
  // hold does not stop a drain.
  localparam int unsigned CMP_HOLD = 2;
  localparam int unsigned CMP_DEPTH = CMP_HOLD + 3 + VCS_PER_CLASS;
  localparam int unsigned CMP_COUNT_W = $clog2(CMP_DEPTH + 1);

  function automatic int unsigned group_of(cop_e kind);
    case (kind)
      COP_SNOOP: return GRP_SNP;
      default:   return GRP_UPD;
    endcase
  endfunction

  // Node IDs of configured agents
  logic [NUM_NODES-1:0] node_is_agent_d, node_is_agent_q;

  always_comb begin
    node_is_agent_d = '0;
    for (int unsigned a = 0; a < NUM_AGENTS; a++) begin
      if (agent_cfg_i[a].valid) begin
        node_is_agent_d[agent_cfg_i[a].node] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      node_is_agent_q <= '0;
    end else begin
      node_is_agent_q <= node_is_agent_d;
    end
  end

  // Completes from departures
  typedef struct packed {
    opcode_e             opcode;
    logic [NODE_W-1:0]   dst_id;
    logic [TXN_W-1:0]    txn_id;
    logic [ADDR_W-1:0]   addr;
  } complete_t;

  logic [NUM_PORTS-1:0] depart_valid_q;
  complete_t depart_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] cmp_push;
  logic [NUM_PORTS-1:0] cmp_room;
  logic [NUM_PORTS-1:0] cmp_valid;
  logic [NUM_PORTS-1:0] cmp_pop;
  complete_t cmp_head[NUM_PORTS];
  coh_op_t cmp_op[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_complete
    logic [$bits(complete_t)-1:0] entry_out;
    logic [CMP_COUNT_W-1:0] count;
    logic unused_depart;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        depart_valid_q[p] <= 1'b0;
        depart_q[p]       <= '0;
      end else begin
        depart_valid_q[p]  <= depart_i[p].valid;
        depart_q[p].opcode <= depart_i[p].hdr.opcode;
        depart_q[p].dst_id <= depart_i[p].hdr.dst_id;
        depart_q[p].txn_id <= depart_i[p].hdr.txn_id;
        depart_q[p].addr   <= depart_i[p].hdr.addr;
      end
    end

    assign unused_depart = ^{depart_i[p].src_port, depart_i[p].egr_port, depart_i[p].hdr};

    // The tail of a read completion to a caching agent, sent or discarded
    assign cmp_push[p] = depart_valid_q[p] && (depart_q[p].opcode == OP_CMP_DATA ||
        depart_q[p].opcode == OP_DATA_ERR) && node_is_agent_q[depart_q[p].dst_id];

    csw_fifo #(
        .DEPTH(CMP_DEPTH),
        .WIDTH($bits(complete_t))
    ) u_cmp_fifo (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .valid_i(cmp_push[p]),
        .ready_o(cmp_room[p]),
        .data_i (depart_q[p]),
        .valid_o(cmp_valid[p]),
        .ready_i(cmp_pop[p]),
        .data_o (entry_out),
        .count_o(count)
    );

    assign cmp_head[p] = complete_t'(entry_out);

    // Registered hold. The egress meets it in its tx pick, so we load the
    // hold of next cycle's count instead of decoding the count there.
    logic [CMP_COUNT_W-1:0] count_next;
    logic hold_q;

    assign count_next = count + CMP_COUNT_W'(cmp_push[p] && cmp_room[p]) -
        CMP_COUNT_W'(cmp_valid[p] && cmp_pop[p]);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hold_q <= 1'b0;
      end else begin
        hold_q <= count_next >= CMP_COUNT_W'(CMP_HOLD);
      end
    end

    assign cmp_hold_o[p] = hold_q;

    `CSW_ASSERT(HoldMatchesCount, hold_q == (count >= CMP_COUNT_W'(CMP_HOLD)))

    always_comb begin
      cmp_op[p]            = '0;
      cmp_op[p].valid      = cmp_valid[p];
      cmp_op[p].kind       = COP_COMPLETE;
      cmp_op[p].port       = PORT_W'(p);
      cmp_op[p].hdr.opcode = cmp_head[p].opcode;
      cmp_op[p].hdr.dst_id = cmp_head[p].dst_id;
      cmp_op[p].hdr.src_id = NODE_SWITCH;
      cmp_op[p].hdr.txn_id = cmp_head[p].txn_id;
      cmp_op[p].hdr.addr   = cmp_head[p].addr;
    end

    `CSW_ASSERT(CompleteNotLost, cmp_push[p] |-> cmp_room[p])
  end

  // Operation queues per slice and group
  logic [NUM_PORTS-1:0] port_gnt[NUM_SLICES][NUM_GROUPS];
  logic [NUM_PORTS-1:0] cmp_gnt[NUM_SLICES];
  coh_op_t queue_head[NUM_SLICES][NUM_GROUPS];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
      localparam int unsigned NUM_REQ = (g == GRP_UPD) ? 2 * NUM_PORTS : NUM_PORTS;
      localparam int unsigned DEPTH = (g == GRP_LKP) ? LKP_DEPTH : OP_DEPTH;

      logic [NUM_REQ-1:0] req;
      logic [NUM_REQ-1:0] gnt;
      logic [$clog2(NUM_REQ)-1:0] unused_idx;
      logic any;
      logic room;
      coh_op_t push_op;
      logic [OP_W-1:0] head_bits;
      logic head_valid;
      logic pop;
      logic [$clog2(DEPTH+1)-1:0] unused_count;

      // Port requests, and the Completes beside them in the update group
      for (genvar p = 0; p < NUM_PORTS; p++) begin : g_req
        if (g == GRP_LKP) begin : g_lkp_req
          assign req[p] = room && op_lkp_i[p][s].valid;
        end else begin : g_op_req
          assign req[p] = room && op_i[p].valid && op_i[p].hdr.addr[SLICE_W-1:0] == SLICE_W'(s) &&
              group_of(op_i[p].kind) == g;
        end
        if (g == GRP_UPD) begin : g_cmp_req
          assign req[NUM_PORTS+p] = room && cmp_valid[p] &&
              cmp_head[p].addr[SLICE_W-1:0] == SLICE_W'(s);
        end
      end

      csw_rr_arb #(
          .N(NUM_REQ)
      ) u_arb (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .req_i   (req),
          .update_i(any),
          .gnt_o   (gnt),
          .idx_o   (unused_idx),
          .any_o   (any)
      );

      assign port_gnt[s][g] = gnt[NUM_PORTS-1:0];
      if (g == GRP_UPD) begin : g_cmp_gnt
        assign cmp_gnt[s] = gnt[2*NUM_PORTS-1:NUM_PORTS];
      end

      always_comb begin
        push_op = '0;
        for (int unsigned p = 0; p < NUM_PORTS; p++) begin
          if (g == GRP_LKP) begin
            push_op |= gnt[p] ? op_lkp_i[p][s] : '0;
          end else begin
            push_op |= gnt[p] ? op_i[p] : '0;
          end
        end
        if (g == GRP_UPD) begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            push_op |= gnt[NUM_PORTS+p] ? cmp_op[p] : '0;
          end
        end
      end

      csw_fifo #(
          .DEPTH(DEPTH),
          .WIDTH(OP_W)
      ) u_fifo (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(any),
          .ready_o(room),
          .data_i (push_op),
          .valid_o(head_valid),
          .ready_i(pop),
          .data_o (head_bits),
          .count_o(unused_count)
      );

      always_comb begin
        queue_head[s][g] = coh_op_t'(head_bits);
        queue_head[s][g].valid = head_valid;
      end

      if (g == GRP_UPD) begin : g_pop_upd
        assign pop = upd_ready_i[s];
      end else if (g == GRP_SNP) begin : g_pop_snp
        assign pop = snp_ready_i[s];
      end else begin : g_pop_lkp
        assign pop = lkp_ready_i[s];
      end

      `CSW_ASSERT(PushHasRoom, any |-> room)
    end

    assign upd_op_o[s] = queue_head[s][GRP_UPD];
    assign snp_op_o[s] = queue_head[s][GRP_SNP];
    assign lkp_op_o[s] = queue_head[s][GRP_LKP];
  end

  // Port readies and Complete pops
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      op_ready_o[p] = 1'b0;
      cmp_pop[p] = 1'b0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        cmp_pop[p] |= cmp_gnt[s][p];
        op_ready_o[p] |= port_gnt[s][GRP_UPD][p] || port_gnt[s][GRP_SNP][p];
        op_lkp_ready_o[p][s] = port_gnt[s][GRP_LKP][p];
      end
    end
  end

  // Releases, registered at the slices
  slice_rel_t slice_rel_q[NUM_SLICES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        slice_rel_q[s] <= '0;
      end
    end else begin
      slice_rel_q <= slice_rel_i;
    end
  end

  // The bit array never fills, so the slices may always release
  assign slice_rel_ready_o = '1;

  // One release bit per (generation, slot) of each port. A held message has
  // one release, and a stale release of an earlier message in the slot can
  // only differ from it in the generation, so no two releases share a bit.
  logic [REL_SLOTS-1:0] rel_onehot[NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rel_decode
    always_comb begin
      rel_onehot[s] = '0;
      rel_onehot[s][{slice_rel_q[s].gen, slice_rel_q[s].slot}] = slice_rel_q[s].valid;
    end
  end

  // Each port takes one bit per cycle, round robin over groups of sixteen
  // bits and lowest first within the group. A slot is released again only
  // after its message has left the buffer and a new one has been through a
  // slice, which takes longer than a turn of the groups, so no bit waits
  // without bound.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_release
    logic [REL_SLOTS-1:0] set;
    logic [REL_SLOTS-1:0] set_drop;
    logic [REL_SLOTS-1:0] take;
    logic [REL_SLOTS-1:0] pend_d, pend_q;
    logic [REL_SLOTS-1:0] drop_d, drop_q;
    logic [REL_GROUPS-1:0] group_any;
    logic [REL_GROUPS-1:0] unused_group_gnt;
    logic [REL_GROUP_W-1:0] group;
    logic [REL_LOW-1:0] unused_low_gnt;
    logic [REL_LOW_W-1:0] low;
    logic unused_low_any;
    logic [REL_IDX_W-1:0] idx;
    logic any;
    coh_rel_t rel_d, rel_q;

    always_comb begin
      set = '0;
      set_drop = '0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (slice_rel_q[s].port == PORT_W'(p)) begin
          set |= rel_onehot[s];
          set_drop |= slice_rel_q[s].drop ? rel_onehot[s] : '0;
        end
      end
    end

    for (genvar g = 0; g < REL_GROUPS; g++) begin : g_group
      assign group_any[g] = pend_q[g*REL_LOW+:REL_LOW] != '0;
    end

    csw_rr_arb #(
        .N(REL_GROUPS)
    ) u_group_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (group_any),
        .update_i(any),
        .gnt_o   (unused_group_gnt),
        .idx_o   (group),
        .any_o   (any)
    );

    csw_prio_arb #(
        .N(REL_LOW)
    ) u_low_arb (
        .req_i(pend_q[group*REL_LOW+:REL_LOW]),
        .gnt_o(unused_low_gnt),
        .idx_o(low),
        .any_o(unused_low_any)
    );

    assign idx = {group, low};

    always_comb begin
      take = '0;
      take[idx] = any;
    end

    assign pend_d = (pend_q & ~take) | set;
    assign drop_d = (drop_q & ~set) | set_drop;

    always_comb begin
      rel_d       = '0;
      rel_d.valid = any;
      rel_d.drop  = drop_q[idx];
      rel_d.slot  = idx[IBUF_PTR_W-1:0];
      rel_d.gen   = idx[IBUF_PTR_W];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pend_q <= '0;
        drop_q <= '0;
        rel_q  <= '0;
      end else begin
        pend_q <= pend_d;
        drop_q <= drop_d;
        rel_q  <= rel_d;
      end
    end

    assign rel_o[p] = rel_q;

    `CSW_ASSERT(ReleaseOnce, (set & pend_q & ~take) == '0)
    `CSW_ASSERT(TakePending, any |-> pend_q[idx])
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS <= MAX_PORTS && NUM_AGENTS <= MAX_AGENTS &&
                   VCS_PER_CLASS <= MAX_VCS_PER_CLASS && OP_DEPTH >= 2 &&
                   LKP_DEPTH >= 2)

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    coh_op_t op;
    logic ready;
    assign op = op_i[p];
    assign ready = op_ready_o[p];

    // Every offer is held until it is taken
    `CSW_ASSERT_HELD(OpHeld, op.valid && !ready, op)
    `CSW_ASSERT(OpKnown, op.valid |-> !$isunknown(op))
    `CSW_ASSERT(OpNotLookup, op.valid |-> op.kind != COP_LOOKUP)

    for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lkp_check
      coh_op_t lkp;
      logic lkp_ready;
      assign lkp = op_lkp_i[p][s];
      assign lkp_ready = op_lkp_ready_o[p][s];

      `CSW_ASSERT_HELD(LookupHeld, lkp.valid && !lkp_ready, lkp)
      `CSW_ASSERT(LookupKnown, lkp.valid |-> !$isunknown(lkp))
      `CSW_ASSERT(LookupOfSlice, lkp.valid |-> lkp.kind == COP_LOOKUP &&
                  lkp.hdr.addr[SLICE_W-1:0] == SLICE_W'(s))
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_check
    `CSW_ASSERT(ReleasePortInRange,
                slice_rel_i[s].valid |-> 32'(slice_rel_i[s].port) < NUM_PORTS)
    for (genvar t = s + 1; t < NUM_SLICES; t++) begin : g_pair
      `CSW_ASSERT(ReleasesDiffer,
                  !(slice_rel_i[s].valid && slice_rel_i[t].valid &&
                    slice_rel_i[s].port == slice_rel_i[t].port &&
                    slice_rel_i[s].slot == slice_rel_i[t].slot &&
                    slice_rel_i[s].gen == slice_rel_i[t].gen))
    end
  end

endmodule
