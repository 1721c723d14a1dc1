`include "csw_assert.svh"

// Checks of the ordering tracker that the proofs and the simulator share
//
// A live entry keeps its key and egress port, a pinned entry keeps its middle
// path, no two live entries of a class share a key, no count wraps, and the
// next-state outputs of the pin are those of the next cycle.
module csw_order_props
  import csw_pkg::*;
#(
    parameter  int unsigned COUNT_W  = 9,
    localparam int unsigned NUM_INCS = 2
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [ORDER_ENTRIES-1:0] live,
    input logic [     DOMAIN_W-1:0] domain_q     [ORDER_ENTRIES],
    input logic [       NODE_W-1:0] dst_q        [ORDER_ENTRIES],
    input logic [       PORT_W-1:0] port_q       [ORDER_ENTRIES],
    input logic [       PATH_W-1:0] path_q       [ORDER_ENTRIES],
    input logic [      COUNT_W-1:0] count_q      [ORDER_ENTRIES],
    input logic [      COUNT_W-1:0] granted_q    [ORDER_ENTRIES],
    input logic [ORDER_ENTRIES-1:0] pinned_next_o,
    input logic [       PATH_W-1:0] path_next_o  [ORDER_ENTRIES],
    input logic [ORDER_ENTRIES-1:0] depart_q,
    input logic [ORDER_ENTRIES-1:0] discard_q,
    input logic [     NUM_INCS-1:0] inc_valid_i,
    input logic [  ORDER_IDX_W-1:0] inc_idx_i    [     NUM_INCS],
    input logic                     gnt_valid_i,
    input logic [  ORDER_IDX_W-1:0] gnt_idx_i
);

  localparam logic [COUNT_W:0] COUNT_MAX = (COUNT_W + 1)'({COUNT_W{1'b1}});

  for (genvar e = 0; e < ORDER_ENTRIES; e++) begin : g_entry
    // Next-state sums, one bit wider than the counts
    logic [COUNT_W:0] count_up, count_down, granted_up, granted_down;

    always_comb begin
      count_up = (COUNT_W + 1)'(count_q[e]);
      for (int unsigned i = 0; i < NUM_INCS; i++) begin
        count_up += (COUNT_W + 1)'(inc_valid_i[i] && inc_idx_i[i] == ORDER_IDX_W'(e));
      end
      count_down = (COUNT_W + 1)'(depart_q[e]) + (COUNT_W + 1)'(discard_q[e]);
      granted_up = (COUNT_W + 1)'(granted_q[e]) +
          (COUNT_W + 1)'(gnt_valid_i && gnt_idx_i == ORDER_IDX_W'(e));
      granted_down = (COUNT_W + 1)'(depart_q[e]);
    end

    CountNoWrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        count_up <= COUNT_MAX && (COUNT_W + 1)'(count_q[e]) >= count_down);
    GrantedNoWrap :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        granted_up <= COUNT_MAX && (COUNT_W + 1)'(granted_q[e]) >= granted_down);

    // Later live entries of the class
    localparam int unsigned CLASS_END = e < ORDER_PER_CLASS ? ORDER_PER_CLASS : ORDER_ENTRIES;
    for (genvar f = e + 1; f < CLASS_END; f++) begin : g_other
      LiveKeysApart :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(live[e] && live[f] && domain_q[e] == domain_q[f] && dst_q[e] == dst_q[f]));
    end

    // Key and egress port of the entry, and whether it is pinned
    localparam int unsigned PIN_W = DOMAIN_W + NODE_W + PORT_W;
    logic [PIN_W-1:0] pin;
    logic [PATH_W-1:0] path;
    logic pinned;

    assign pin = {domain_q[e], dst_q[e], port_q[e]};
    assign path = path_q[e];
    assign pinned = granted_q[e] != '0;

    `CSW_ASSERT_HELD(PinKept, live[e], pin)
    `CSW_ASSERT_HELD(PathKept, pinned, path)

    // The next-state outputs give the pin and path of the next cycle
    logic pinned_next_q;
    logic [PATH_W-1:0] path_next_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pinned_next_q <= 1'b0;
        path_next_q   <= '0;
      end else begin
        pinned_next_q <= pinned_next_o[e];
        path_next_q   <= path_next_o[e];
      end
    end

    NextPinExact :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pinned == pinned_next_q && path == path_next_q);
  end

endmodule
