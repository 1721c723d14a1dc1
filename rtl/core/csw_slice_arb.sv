// Arbitrate stage of the slice pipeline
//
// Starts at most one operation per cycle: the slice's own timeout work, then
// updates, retried snoops, new snoops, retried Lookups and new Lookups. A
// candidate waits while its set is in stages 2 to 5 or in a write buffer of
// the bank, or while the queue or table it may fill has no room. Room is kept
// as counts of entries taken plus reservations of the operations in flight,
// which the decide stage gives back when an operation turns out not to need
// them.
`include "csw_assert.svh"

module csw_slice_arb
  import csw_pkg::*;
#(
    parameter int unsigned SET_W         = 11,
    parameter int unsigned QUEUE_DEPTH   = 8,
    parameter int unsigned TMO_EVT_DEPTH = 4,
    parameter int unsigned NUM_BUSY      = SLICE_BUSY_STAGES
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // Candidates
    input  slice_op_t                     tmo_op_i,
    input  coh_op_t                       upd_op_i,
    input  slice_op_t                     retry_op_i,
    input  coh_op_t                       snp_op_i,
    input  coh_op_t                       lkp_op_i,
    input  logic                          enable_i,
    // Sets held by stages 2 to 5 and by buffered writes
    input  logic      [NUM_BUSY-1:0]            busy_i,
    input  logic      [NUM_BUSY-1:0][SET_W-1:0] busy_set_i,
    // Reservations given back and queue pops
    input  logic                          back_rel_i,
    input  logic                          back_gen_i,
    input  logic                          back_tmo_i,
    input  logic                          back_pend_i,
    input  logic                          back_lkp_i,
    input  logic                          pop_rel_i,
    input  logic                          pop_gen_i,
    input  logic                          pop_tmo_i,
    // Pick
    output logic                          accept_o,
    output slice_op_t                     pick_o,
    output logic                          tmo_take_o,
    output logic                          upd_ready_o,
    output logic                          snp_ready_o,
    output logic                          lkp_ready_o,
    output logic                          retry_take_o
);

  localparam int unsigned NUM_CANDS = 6;
  localparam int unsigned CAND_TMO = 0;
  localparam int unsigned CAND_UPD = 1;
  localparam int unsigned CAND_SNP_RETRY = 2;
  localparam int unsigned CAND_SNP = 3;
  localparam int unsigned CAND_LKP_RETRY = 4;
  localparam int unsigned CAND_LKP = 5;
  localparam int unsigned QCNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned TCNT_W = $clog2(TMO_EVT_DEPTH + 1);
  localparam int unsigned PCNT_W = PEND_IDX_W + 1;

  function automatic slice_op_t from_port(coh_op_t op);
    slice_op_t result;
    result       = '0;
    result.valid = op.valid;
    result.kind  = slice_op_e'(op.kind);
    result.port  = op.port;
    result.slot  = op.slot;
    result.gen   = op.gen;
    result.hdr   = op.hdr;
    return result;
  endfunction

  function automatic logic [SET_W-1:0] set_of(logic [ADDR_W-1:0] addr);
    logic unused_bits;
    unused_bits = ^{addr[ADDR_W-1:SLICE_W+SET_W], addr[SLICE_W-1:0]};
    return addr[SLICE_W+:SET_W];
  endfunction

  slice_op_t [NUM_CANDS-1:0] cand;

  assign cand[CAND_TMO]       = tmo_op_i;
  assign cand[CAND_UPD]       = from_port(upd_op_i);
  assign cand[CAND_SNP_RETRY] = (retry_op_i.kind == SOP_SNOOP) ? retry_op_i : '0;
  assign cand[CAND_SNP]       = from_port(snp_op_i);
  assign cand[CAND_LKP_RETRY] = (retry_op_i.kind == SOP_LOOKUP) ? retry_op_i : '0;
  assign cand[CAND_LKP]       = from_port(lkp_op_i);

  // Room
  logic [QCNT_W-1:0] rel_resv_q, gen_resv_q;
  logic [TCNT_W-1:0] tmo_resv_q;
  logic [PCNT_W-1:0] pend_resv_q, lkp_resv_q;
  logic rel_room, gen_room, tmo_room, pend_room_snp, pend_room_lkp;

  assign rel_room      = rel_resv_q < QCNT_W'(QUEUE_DEPTH);
  assign gen_room      = gen_resv_q < QCNT_W'(QUEUE_DEPTH);
  assign tmo_room      = tmo_resv_q < TCNT_W'(TMO_EVT_DEPTH);
  assign pend_room_snp = pend_resv_q < PCNT_W'(PEND_ENTRIES);
  assign pend_room_lkp = pend_room_snp && lkp_resv_q < PCNT_W'(PEND_ENTRIES - PEND_KEPT);

  // Candidates that may start
  logic [NUM_CANDS-1:0] cand_ok;
  logic tmo_hold;

  assign tmo_hold = tmo_op_i.valid && tmo_room && gen_room;
  logic [NUM_CANDS-1:0] cand_gnt;
  logic [$clog2(NUM_CANDS)-1:0] cand_idx;
  logic cand_any;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CANDS; c++) begin
      logic busy;
      busy = 1'b0;
      for (int unsigned stage = 0; stage < NUM_BUSY; stage++) begin
        busy = busy | (busy_i[stage] && busy_set_i[stage] == set_of(cand[c].hdr.addr));
      end
      cand_ok[c] = cand[c].valid && !busy &&
          (!slice_op_releases(cand[c].kind) || rel_room) &&
          (!slice_op_generates(cand[c].kind) || gen_room);
    end
    cand_ok[CAND_TMO] = cand_ok[CAND_TMO] && tmo_room;
    cand_ok[CAND_SNP] = cand_ok[CAND_SNP] && pend_room_snp;
    cand_ok[CAND_LKP] = cand_ok[CAND_LKP] && pend_room_lkp;
    // A timeout that waits only for its set holds every other candidate
    // back. Its wait then ends once the operations in flight leave, and no
    // operation started behind it can delay the next timeout.
    if (tmo_hold) begin
      cand_ok[NUM_CANDS-1:CAND_TMO+1] = '0;
    end
  end

  csw_prio_arb #(
      .N(NUM_CANDS)
  ) u_pick (
      .req_i(cand_ok),
      .gnt_o(cand_gnt),
      .idx_o(cand_idx),
      .any_o(cand_any)
  );

  always_comb begin
    pick_o = '0;
    for (int unsigned c = 0; c < NUM_CANDS; c++) begin
      pick_o = pick_o | (cand_gnt[c] ? cand[c] : '0);
    end
  end

  assign accept_o     = cand_any && enable_i;
  assign tmo_take_o   = accept_o && cand_gnt[CAND_TMO];
  assign upd_ready_o  = accept_o && cand_gnt[CAND_UPD];
  assign snp_ready_o  = accept_o && cand_gnt[CAND_SNP];
  assign lkp_ready_o  = accept_o && cand_gnt[CAND_LKP];
  assign retry_take_o = accept_o && (cand_gnt[CAND_SNP_RETRY] || cand_gnt[CAND_LKP_RETRY]);

  // Reservations
  logic take_rel, take_gen, take_tmo, take_pend, take_lkp;

  assign take_rel  = accept_o && slice_op_releases(pick_o.kind);
  assign take_gen  = accept_o && slice_op_generates(pick_o.kind);
  assign take_tmo  = accept_o && pick_o.kind == SOP_TIMEOUT;
  assign take_pend = accept_o && !pick_o.retry && pick_o.kind inside {SOP_LOOKUP, SOP_SNOOP};
  assign take_lkp  = accept_o && !pick_o.retry && pick_o.kind == SOP_LOOKUP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_resv_q  <= '0;
      gen_resv_q  <= '0;
      tmo_resv_q  <= '0;
      pend_resv_q <= '0;
      lkp_resv_q  <= '0;
    end else begin
      rel_resv_q  <= rel_resv_q + QCNT_W'(take_rel) - QCNT_W'(back_rel_i) - QCNT_W'(pop_rel_i);
      gen_resv_q  <= gen_resv_q + QCNT_W'(take_gen) - QCNT_W'(back_gen_i) - QCNT_W'(pop_gen_i);
      tmo_resv_q  <= tmo_resv_q + TCNT_W'(take_tmo) - TCNT_W'(back_tmo_i) - TCNT_W'(pop_tmo_i);
      pend_resv_q <= pend_resv_q + PCNT_W'(take_pend) - PCNT_W'(back_pend_i);
      lkp_resv_q  <= lkp_resv_q + PCNT_W'(take_lkp) - PCNT_W'(back_lkp_i);
    end
  end

  logic unused_idx;
  assign unused_idx = ^cand_idx;

  // Checks
  `CSW_ASSERT(RelResvRange, rel_resv_q <= QCNT_W'(QUEUE_DEPTH))
  `CSW_ASSERT(GenResvRange, gen_resv_q <= QCNT_W'(QUEUE_DEPTH))
  `CSW_ASSERT(TmoResvRange, tmo_resv_q <= TCNT_W'(TMO_EVT_DEPTH))
  `CSW_ASSERT(PendResvRange, pend_resv_q <= PCNT_W'(PEND_ENTRIES) &&
              lkp_resv_q <= PCNT_W'(PEND_ENTRIES - PEND_KEPT))
  `CSW_ASSERT(NoResvUnderflow, !(rel_resv_q == '0 && !take_rel && (back_rel_i || pop_rel_i)))
  `CSW_ASSERT(UpdHeld, upd_op_i.valid && !upd_ready_o |=> upd_op_i.valid && $stable(upd_op_i))
  `CSW_ASSERT(SnpHeld, snp_op_i.valid && !snp_ready_o |=> snp_op_i.valid && $stable(snp_op_i))
  `CSW_ASSERT(LkpHeld, lkp_op_i.valid && !lkp_ready_o |=> lkp_op_i.valid && $stable(lkp_op_i))

endmodule
