// Check stage of the filter pipeline: hit way and victim of one set row
//
// The decoded ways come straight from the bank. A way with an uncorrectable
// error is dropped here, so the decide stage writes the row back with that
// way invalid. The victim is the unlocked way of highest {invalid, rank},
// picked by a tournament so that the depth grows with log2 of the ways.
`include "csw_assert.svh"

module csw_sf_check
  import csw_pkg::*;
#(
    parameter int unsigned NUM_AGENTS = 16,
    parameter int unsigned TAG_W      = 27,
    parameter int unsigned WAY_W      = 1 + TAG_W + NUM_AGENTS + SF_RANK_W
) (
    input  logic [SF_WAYS-1:0][WAY_W-1:0] ways_i,
    input  logic [     SF_WAYS-1:0]       uncorr_i,
    input  logic [     SF_WAYS-1:0]       lock_i,
    input  logic [       TAG_W-1:0]       tag_i,
    output logic [SF_WAYS-1:0][WAY_W-1:0] ways_o,
    output logic                          hit_o,
    output logic [    SF_WAY_W-1:0]       hit_way_o,
    output logic                          victim_ok_o,
    output logic [    SF_WAY_W-1:0]       victim_way_o
);

  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [NUM_AGENTS-1:0] sharers;
    logic [SF_RANK_W-1:0]  rank;
  } way_t;

  way_t [SF_WAYS-1:0] ways;
  logic [SF_WAYS-1:0] hits;
  logic [SF_WAYS-1:0] hit_gnt;

  // Uncorrectable ways dropped, tags compared
  always_comb begin
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      ways[w] = ways_i[w];
      if (uncorr_i[w]) begin
        ways[w].valid   = 1'b0;
        ways[w].sharers = '0;
      end
      hits[w] = ways[w].valid && ways[w].tag == tag_i;
    end
  end

  assign ways_o = ways;

  csw_prio_arb #(
      .N(SF_WAYS)
  ) u_hit_pick (
      .req_i(hits),
      .gnt_o(hit_gnt),
      .idx_o(hit_way_o),
      .any_o(hit_o)
  );

  // Victim tournament
  always_comb begin
    logic [SF_WAYS-1:0] ok;
    logic [SF_WAYS-1:0][SF_RANK_W:0] key;
    logic [SF_WAYS-1:0][SF_WAY_W-1:0] idx;
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      ok[w]  = !lock_i[w];
      key[w] = {!ways[w].valid, ways[w].rank};
      idx[w] = SF_WAY_W'(w);
    end
    for (int unsigned span = 1; span < SF_WAYS; span = span * 2) begin
      for (int unsigned w = 0; w < SF_WAYS; w = w + 2 * span) begin
        if (ok[w+span] && (!ok[w] || key[w+span] > key[w])) begin
          ok[w]  = 1'b1;
          key[w] = key[w+span];
          idx[w] = idx[w+span];
        end
      end
    end
    victim_ok_o  = ok[0];
    victim_way_o = idx[0];
  end

  logic unused_grant;
  assign unused_grant = ^hit_gnt;

  `CSW_ASSERT_INIT(ParamCheck, WAY_W == 1 + TAG_W + NUM_AGENTS + SF_RANK_W)

endmodule
