// Proof wrapper of the ordering tracker
//
// The inputs follow the ordering route's contract. An entry is opened only
// where the tracker offers a free one, for a key that no live entry of the
// class holds, and messages are counted only on live or opening entries. The
// wrapper keeps its own record of each entry's key and port and of its
// messages, waiting or granted, and reports a departure only for a granted
// message, on the egress of its entry. At most LIMIT messages of an entry are
// in flight. The tracker must agree with the record.
module csw_order_formal
  import csw_pkg::*;
#(
    parameter int unsigned LIMIT = 509,
    localparam int unsigned NUM_PORTS = 2,
    localparam int unsigned COUNT_W = 9
) (
    input logic clk_i,
    input logic reset_i,
    // opens, one per lookup
    input logic [1:0] open_valid_i,
    input logic [DOMAIN_W-1:0] open_domain_i[2],
    input logic [NODE_W-1:0] open_dst_i[2],
    input logic [PORT_W-1:0] open_port_i[2],
    input logic [1:0] open_data_i,
    input logic [1:0] open_hold_i,
    input logic [ORDER_ENTRIES-1:0] unhold_i,
    input logic [1:0] inc_valid_i,
    input logic [ORDER_IDX_W-1:0] inc_idx_i[2],
    input logic discard_valid_i,
    input logic [ORDER_IDX_W-1:0] discard_idx_i,
    input logic gnt_valid_i,
    input logic [ORDER_IDX_W-1:0] gnt_idx_i,
    input logic [PATH_W-1:0] gnt_path_i,
    input logic [NUM_PORTS-1:0] depart_valid_i,
    input logic [ORDER_IDX_W-1:0] depart_idx_i[NUM_PORTS],
    input depart_t other_i[NUM_PORTS]
);

  localparam logic [COUNT_W-1:0] LIMIT_COUNT = COUNT_W'(LIMIT);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  logic [1:0] hit;
  logic [ORDER_IDX_W-1:0] hit_idx[2];
  logic [PORT_W-1:0] hit_port[2];
  logic [1:0] free_any;
  logic [ORDER_IDX_W-1:0] free_idx[2];
  logic [1:0] open_valid;
  logic [ORDER_IDX_W-1:0] open_idx[2];
  logic [ORDER_ENTRIES-1:0] hold_q;
  logic [ORDER_ENTRIES-1:0] held;
  logic [ORDER_ENTRIES-1:0] pinned;
  logic [PATH_W-1:0] path[ORDER_ENTRIES];
  logic [ORDER_ENTRIES-1:0] pinned_next;
  logic [PATH_W-1:0] path_next[ORDER_ENTRIES];
  logic busy;
  depart_t depart[NUM_PORTS];

  csw_order #(
      .NUM_PORTS  (NUM_PORTS),
      .PORT_ID    (0),
      .NUM_LOOKUPS(2),
      .FILTER     (1'b0)
  ) u_order (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .lookup_data_i   (open_data_i),
      .lookup_domain_i (open_domain_i),
      .lookup_dst_i    (open_dst_i),
      .hit_o           (hit),
      .hit_idx_o       (hit_idx),
      .hit_port_o      (hit_port),
      .free_any_o      (free_any),
      .free_idx_o      (free_idx),
      .open_valid_i    (open_valid),
      .open_idx_i      (open_idx),
      .open_domain_i   (open_domain_i),
      .open_dst_i      (open_dst_i),
      .open_port_i     (open_port_i),
      .hold_i          (hold_q),
      .inc_valid_i     (inc_valid_i),
      .inc_idx_i       (inc_idx_i),
      .discard_valid_i (discard_valid_i),
      .discard_idx_i   (discard_idx_i),
      .held_set_i      ('0),
      .held_set_idx_i  ('{default: '0}),
      .held_clear_i    (1'b0),
      .held_clear_idx_i('0),
      .held_o          (held),
      .gnt_valid_i     (gnt_valid_i),
      .gnt_idx_i       (gnt_idx_i),
      .gnt_path_i      (gnt_path_i),
      .depart_i        (depart),
      .pinned_o        (pinned),
      .path_o          (path),
      .pinned_next_o   (pinned_next),
      .path_next_o     (path_next),
      .busy_o          (busy)
  );

  bind csw_order csw_order_props #(
      .COUNT_W(COUNT_W)
  ) u_order_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .live         (live),
      .domain_q     (domain_q),
      .dst_q        (dst_q),
      .port_q       (port_q),
      .path_q       (path_q),
      .count_q      (count_q),
      .granted_q    (granted_q),
      .pinned_next_o(pinned_next_o),
      .path_next_o  (path_next_o),
      .depart_q     (depart_q),
      .discard_q    (discard_q),
      .inc_valid_i  (inc_valid_i),
      .inc_idx_i    (inc_idx_i),
      .gnt_valid_i  (gnt_valid_i),
      .gnt_idx_i    (gnt_idx_i)
  );

  // Opens take the free entry of their class, after a lookup that missed
  always_comb begin
    for (int unsigned o = 0; o < 2; o++) begin
      open_valid[o] = open_valid_i[o] && !hit[o] && free_any[open_data_i[o]] &&
          open_port_i[o] < PORT_W'(NUM_PORTS);
      open_idx[o] = free_idx[open_data_i[o]];
    end
  end

  // Both opens of one cycle are of different classes, as the route's are
  always_comb begin
    assume (!(&open_valid_i) || open_data_i[0] != open_data_i[1]);
  end

  // Record of each entry
  logic [DOMAIN_W-1:0] key_domain_q[ORDER_ENTRIES];
  logic [NODE_W-1:0] key_dst_q[ORDER_ENTRIES];
  logic [PORT_W-1:0] key_port_q[ORDER_ENTRIES];
  logic [COUNT_W-1:0] waiting_q[ORDER_ENTRIES];
  logic [COUNT_W-1:0] inside_q[ORDER_ENTRIES];
  logic [ORDER_ENTRIES-1:0] opening, departing;
  logic [1:0] incs[ORDER_ENTRIES];

  always_comb begin
    for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
      opening[e] = 1'b0;
      incs[e] = '0;
      departing[e] = 1'b0;
      for (int unsigned o = 0; o < 2; o++) begin
        opening[e] |= open_valid[o] && open_idx[o] == ORDER_IDX_W'(e);
        incs[e] += 2'(inc_valid_i[o] && inc_idx_i[o] == ORDER_IDX_W'(e));
      end
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        departing[e] |= depart_valid_i[p] && depart_idx_i[p] == ORDER_IDX_W'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
        key_domain_q[e] <= '0;
        key_dst_q[e] <= '0;
        key_port_q[e] <= '0;
        waiting_q[e] <= '0;
        inside_q[e] <= '0;
      end
      hold_q <= '0;
    end else begin
      for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
        for (int unsigned o = 0; o < 2; o++) begin
          if (open_valid[o] && open_idx[o] == ORDER_IDX_W'(e)) begin
            key_domain_q[e] <= open_domain_i[o];
            key_dst_q[e] <= open_dst_i[o];
            key_port_q[e] <= open_port_i[o];
          end
        end
        waiting_q[e] <= waiting_q[e] + COUNT_W'(incs[e]) -
            COUNT_W'(gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e)) -
            COUNT_W'(discard_valid_i && discard_idx_i == ORDER_IDX_W'(e));
        inside_q[e] <= inside_q[e] + COUNT_W'(gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e)) -
            COUNT_W'(departing[e]);
        if (opening[e]) begin
          hold_q[e] <= open_hold_i[e>=ORDER_PER_CLASS];
        end else if (unhold_i[e]) begin
          hold_q[e] <= 1'b0;
        end
      end
    end
  end

  // Messages: counted on a live or opening entry, granted or discarded while
  // waiting, departed once granted, and never more than LIMIT of an entry
  always_comb begin
    for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
      assume (incs[e] == '0 || u_order.live[e] || opening[e]);
      assume ((COUNT_W + 1)'(waiting_q[e]) + (COUNT_W + 1)'(inside_q[e]) +
              (COUNT_W + 1)'(incs[e]) <=
              (COUNT_W + 1)'(LIMIT_COUNT));
      assume (!(gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e)) ||
              (waiting_q[e] != '0 && (!pinned[e] || gnt_path_i == path[e])));
      assume (!(discard_valid_i && discard_idx_i == ORDER_IDX_W'(e)) ||
              waiting_q[e] >= COUNT_W'(gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e)) + COUNT_W'(1));
      assume (!departing[e] || inside_q[e] != '0);
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      assume (!depart_valid_i[p] || key_port_q[depart_idx_i[p]] == PORT_W'(p));
    end
  end

  // Departure reports: a granted message of the entry on its own egress, or
  // traffic of another rx port
  always_comb begin
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      depart[p] = other_i[p];
      depart[p].src_port = PORT_W'(1);
      if (depart_valid_i[p]) begin
        depart[p] = '0;
        depart[p].valid = 1'b1;
        depart[p].src_port = PORT_W'(0);
        depart[p].egr_port = PORT_W'(p);
        depart[p].hdr.opcode = depart_idx_i[p] >= ORDER_IDX_W'(ORDER_PER_CLASS) ?
            OP_WR_POSTED : OP_RD_SHARED;
        depart[p].hdr.ordered = 1'b1;
        depart[p].hdr.domain = key_domain_q[depart_idx_i[p]];
        depart[p].hdr.dst_id = key_dst_q[depart_idx_i[p]];
      end
    end
  end

  // The tracker agrees with the record
  logic [ORDER_ENTRIES-1:0] in_use;

  always_comb begin
    for (int unsigned e = 0; e < ORDER_ENTRIES; e++) begin
      in_use[e] = hold_q[e] || waiting_q[e] != '0 || inside_q[e] != '0;
    end
  end

  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_check
    OpenOnIdle :
    assert property (@(posedge clk_i) disable iff (!rst_n) !opening[e] || !in_use[e]);

    localparam int unsigned CLASS_END = e < ORDER_PER_CLASS ? ORDER_PER_CLASS : ORDER_ENTRIES;
    for (genvar f = e + 1; f < CLASS_END; f++) begin : g_other
      KeysApart :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !(in_use[e] && in_use[f] && key_domain_q[e] == key_domain_q[f] &&
            key_dst_q[e] == key_dst_q[f]));
    end

    CountExact :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        u_order.count_q[e] == waiting_q[e] + inside_q[e] + COUNT_W'(u_order.depart_q[e]) +
        COUNT_W'(u_order.discard_q[e]));
    GrantedExact :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        u_order.granted_q[e] == inside_q[e] + COUNT_W'(u_order.depart_q[e]));
    KeyKept :
    assert property (@(posedge clk_i) disable iff (!rst_n)
        !in_use[e] || (u_order.port_q[e] == key_port_q[e] &&
        u_order.domain_q[e] == key_domain_q[e] && u_order.dst_q[e] == key_dst_q[e]));
  end

  logic unused;
  assign unused = ^{hit_port[0], hit_port[1], held, busy, pinned_next};

endmodule
