// Ordering tracker of one ingress
//
// Each entry holds one ordering domain (class, domain, destination ID) of this
// rx port with the egress it is pinned to and two counts: messages routed and
// not yet gone (count) and those of them granted into the first fabric stage
// (granted). An entry is live while its count is above zero or an rx message
// being received holds it, and only a live entry pins. Departures are matched
// by key against the departure report of each entry's own egress, so every
// entry sees at most one departure per cycle.
`include "csw_assert.svh"

module csw_order
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned NUM_LOOKUPS = 3,
    parameter bit FILTER = 1'b0,
    localparam int unsigned NUM_OPENS = 2,
    localparam int unsigned NUM_INCS = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // lookups, class bit 0 for request and 1 for data
    input  logic    [  NUM_LOOKUPS-1:0] lookup_data_i,
    input  logic    [     DOMAIN_W-1:0] lookup_domain_i [  NUM_LOOKUPS],
    input  logic    [       NODE_W-1:0] lookup_dst_i    [  NUM_LOOKUPS],
    output logic    [  NUM_LOOKUPS-1:0] hit_o,
    output logic    [  ORDER_IDX_W-1:0] hit_idx_o       [  NUM_LOOKUPS],
    output logic    [       PORT_W-1:0] hit_port_o      [  NUM_LOOKUPS],
    // lowest entry that is not live, per class
    output logic    [              1:0] free_any_o,
    output logic    [  ORDER_IDX_W-1:0] free_idx_o      [            2],
    // entry opened for a new domain
    input  logic    [    NUM_OPENS-1:0] open_valid_i,
    input  logic    [  ORDER_IDX_W-1:0] open_idx_i      [    NUM_OPENS],
    input  logic    [     DOMAIN_W-1:0] open_domain_i   [    NUM_OPENS],
    input  logic    [       NODE_W-1:0] open_dst_i      [    NUM_OPENS],
    input  logic    [       PORT_W-1:0] open_port_i     [    NUM_OPENS],
    // entries held by messages still being received
    input  logic    [ORDER_ENTRIES-1:0] hold_i,
    // message linked into a VOQ
    input  logic    [     NUM_INCS-1:0] inc_valid_i,
    input  logic    [  ORDER_IDX_W-1:0] inc_idx_i       [     NUM_INCS],
    // VOQ head discarded by the head timeout
    input  logic                        discard_valid_i,
    input  logic    [  ORDER_IDX_W-1:0] discard_idx_i,
    // ordered caching read held for its slice, set when it is counted
    input  logic    [    NUM_OPENS-1:0] held_set_i,
    input  logic    [  ORDER_IDX_W-1:0] held_set_idx_i  [    NUM_OPENS],
    input  logic                        held_clear_i,
    input  logic    [  ORDER_IDX_W-1:0] held_clear_idx_i,
    output logic    [ORDER_ENTRIES-1:0] held_o,
    // grant into the first stage
    input  logic                        gnt_valid_i,
    input  logic    [  ORDER_IDX_W-1:0] gnt_idx_i,
    input  logic    [       PATH_W-1:0] gnt_path_i,
    // departures of every egress
    input  depart_t                     depart_i        [    NUM_PORTS],
    // middle-path pin per entry, and its value in the next cycle
    output logic    [ORDER_ENTRIES-1:0] pinned_o,
    output logic    [       PATH_W-1:0] path_o          [ORDER_ENTRIES],
    output logic    [ORDER_ENTRIES-1:0] pinned_next_o,
    output logic    [       PATH_W-1:0] path_next_o     [ORDER_ENTRIES],
    output logic                        busy_o
);

  // Wide enough for every buffer slot of the ingress, the fabric and the egress
  localparam int unsigned COUNT_W = 9;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [DOMAIN_W-1:0] domain_q[ORDER_ENTRIES];
  logic [NODE_W-1:0] dst_q[ORDER_ENTRIES];
  logic [PORT_W-1:0] port_q[ORDER_ENTRIES];
  logic [PATH_W-1:0] path_d[ORDER_ENTRIES], path_q[ORDER_ENTRIES];
  logic [COUNT_W-1:0] count_d[ORDER_ENTRIES], count_q[ORDER_ENTRIES];
  logic [COUNT_W-1:0] granted_d[ORDER_ENTRIES], granted_q[ORDER_ENTRIES];
  logic [ORDER_ENTRIES-1:0] live;
  logic [ORDER_ENTRIES-1:0] depart_d, depart_q;
  logic [ORDER_ENTRIES-1:0] discard_q;
  logic [ORDER_ENTRIES-1:0] held_q;

  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_live
    assign live[e] = count_q[e] != '0 || hold_i[e];
  end

  // Lookups
  for (genvar l = 0; l < NUM_LOOKUPS; l++) begin : g_lookup
    logic [ORDER_ENTRIES-1:0] match;

    for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_match
      localparam bit IS_DATA = e >= ORDER_PER_CLASS;
      assign match[e] = live[e] && lookup_data_i[l] == IS_DATA &&
          domain_q[e] == lookup_domain_i[l] && dst_q[e] == lookup_dst_i[l];
    end

    always_comb begin
      hit_idx_o[l]  = '0;
      hit_port_o[l] = '0;
      for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
        if (match[e]) begin
          hit_idx_o[l]  = ORDER_IDX_W'(e);
          hit_port_o[l] = port_q[e];
        end
      end
    end

    assign hit_o[l] = match != '0;

    `CSW_ASSERT(LiveKeysApart, $onehot0(match))
  end

  // Free entry per class
  for (genvar c = 0; c < 2; c++) begin : g_free
    logic [ORDER_PER_CLASS-1:0] idle, idle_gnt;
    logic [$clog2(ORDER_PER_CLASS)-1:0] idle_idx;

    assign idle = ~live[c*ORDER_PER_CLASS+:ORDER_PER_CLASS];

    csw_prio_arb #(
        .N(ORDER_PER_CLASS)
    ) u_free_pick (
        .req_i(idle),
        .gnt_o(idle_gnt),
        .idx_o(idle_idx),
        .any_o(free_any_o[c])
    );

    assign free_idx_o[c] = ORDER_IDX_W'(c * ORDER_PER_CLASS + 32'(idle_idx));

    logic unused_idle_gnt;
    assign unused_idle_gnt = ^idle_gnt;
  end

  // Departure match against the report of the pinned egress, applied a cycle
  // later. The late decrement only keeps a pin one cycle longer. Each report
  // is cut down to the key fields first, so the per-entry muxes stay narrow.
  typedef struct packed {
    logic                mine;
    logic                data;
    logic [DOMAIN_W-1:0] domain;
    logic [NODE_W-1:0]   dst_id;
  } report_t;

  report_t report[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_report
    cls_e cls;
    assign cls = opcode_class(depart_i[p].hdr.opcode);
    assign report[p].mine = depart_i[p].valid && depart_i[p].src_port == PORT_W'(PORT_ID) &&
        depart_i[p].hdr.ordered &&
        (cls == CLS_REQ || (cls == CLS_DAT && !(FILTER && depart_i[p].hdr.mcast)));
    assign report[p].data = cls == CLS_DAT;
    assign report[p].domain = depart_i[p].hdr.domain;
    assign report[p].dst_id = depart_i[p].hdr.dst_id;

    logic unused_report;
    assign unused_report = ^{depart_i[p].egr_port, depart_i[p].hdr};
  end

  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_depart
    localparam bit IS_DATA = e >= ORDER_PER_CLASS;
    report_t seen;

    always_comb begin
      seen = '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (port_q[e] == PORT_W'(p)) begin
          seen = report[p];
        end
      end
    end

    assign depart_d[e] = count_q[e] != '0 && seen.mine && seen.data == IS_DATA &&
        seen.domain == domain_q[e] && seen.dst_id == dst_q[e];
  end

  // Counts
  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_count
    logic [1:0] incs;
    logic open;
    logic gnt_hit;

    assign gnt_hit = gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e);

    always_comb begin
      incs = '0;
      open = 1'b0;
      for (int unsigned i = 0; i < NUM_INCS; i++) begin
        if (inc_valid_i[i] && inc_idx_i[i] == ORDER_IDX_W'(e)) begin
          incs = incs + 1'b1;
        end
      end
      for (int unsigned o = 0; o < NUM_OPENS; o++) begin
        if (open_valid_i[o] && open_idx_i[o] == ORDER_IDX_W'(e)) begin
          open = 1'b1;
        end
      end
      count_d[e] = count_q[e] + COUNT_W'(incs) - COUNT_W'(depart_q[e]) - COUNT_W'(discard_q[e]);
      granted_d[e] = granted_q[e] + COUNT_W'(gnt_hit) - COUNT_W'(depart_q[e]);
      path_d[e] = gnt_hit ? gnt_path_i : path_q[e];
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        domain_q[e] <= '0;
        dst_q[e] <= '0;
        port_q[e] <= '0;
        path_q[e] <= '0;
        count_q[e] <= '0;
        granted_q[e] <= '0;
        depart_q[e] <= 1'b0;
        discard_q[e] <= 1'b0;
        held_q[e] <= 1'b0;
      end else begin
        path_q[e]    <= path_d[e];
        count_q[e]   <= count_d[e];
        granted_q[e] <= granted_d[e];
        depart_q[e]  <= depart_d[e];
        discard_q[e] <= discard_valid_i && discard_idx_i == ORDER_IDX_W'(e);
        for (int unsigned o = 0; o < NUM_OPENS; o++) begin
          if (open_valid_i[o] && open_idx_i[o] == ORDER_IDX_W'(e)) begin
            domain_q[e] <= open_domain_i[o];
            dst_q[e] <= open_dst_i[o];
            port_q[e] <= open_port_i[o];
          end
        end
        if (held_clear_i && held_clear_idx_i == ORDER_IDX_W'(e)) begin
          held_q[e] <= 1'b0;
        end
        for (int unsigned o = 0; o < NUM_OPENS; o++) begin
          if (held_set_i[o] && held_set_idx_i[o] == ORDER_IDX_W'(e)) begin
            held_q[e] <= 1'b1;
          end
        end
      end
    end

    assign pinned_o[e] = granted_q[e] != '0;
    assign held_o[e]   = held_q[e];

    `CSW_ASSERT(HeldCounted, held_q[e] |-> count_q[e] != '0)
    `CSW_ASSERT(HeldOnce,
                held_q[e] |-> !(held_set_i[0] && held_set_idx_i[0] == ORDER_IDX_W'(e)) &&
                                     !(held_set_i[1] && held_set_idx_i[1] == ORDER_IDX_W'(e)))
    assign path_o[e] = path_q[e];

    // Next pin, for the offer registers of the queues. It is built without
    // the count's adder, so the grant meets only an OR here. A departure
    // takes the pin away only from the last granted message.
    assign pinned_next_o[e] = gnt_hit || granted_q[e] > COUNT_W'(depart_q[e]);
    assign path_next_o[e] = path_d[e];

    `CSW_ASSERT(PinnedNextExact, pinned_next_o[e] == (granted_d[e] != '0))

    `CSW_ASSERT(OpenIdle, open |-> !live[e] && !depart_q[e] && !discard_q[e])
    `CSW_ASSERT(CountNoOverflow, count_q[e] <= COUNT_MAX - 2)
    `CSW_ASSERT(CountNoUnderflow, count_q[e] >= COUNT_W'(depart_q[e]) + COUNT_W'(discard_q[e]))
    `CSW_ASSERT(GrantedNoUnderflow, granted_q[e] >= COUNT_W'(depart_q[e]))
    `CSW_ASSERT(GrantedWithinCount, granted_q[e] <= count_q[e])
    `CSW_ASSERT(IncOnLive, incs != '0 |-> live[e] || open)
    `CSW_ASSERT(GrantOnCounted, gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e) |-> count_q[e] != '0)
  end

  always_comb begin
    busy_o = 1'b0;
    for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
      busy_o |= count_q[e] != '0;
    end
  end

  // Checks
  `CSW_ASSERT_INIT(
      ParamCheck,
      NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && PORT_ID < NUM_PORTS && NUM_LOOKUPS >= 1)
  `CSW_ASSERT(OpensApart, &open_valid_i |-> open_idx_i[0] != open_idx_i[1])
  `CSW_ASSERT(DiscardKnown, !$isunknown({discard_valid_i, gnt_valid_i, inc_valid_i, open_valid_i}))

endmodule
