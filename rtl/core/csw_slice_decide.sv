// Decide stage of the slice pipeline
//
// Applies one operation to the row it read and to the tracker entries the
// check stage found, following the operation rules of the coherence
// specification. Everything here is combinational. The core registers the
// new row for the write stage and hands the tracker, pending table and queue
// changes to their owners at the end of the cycle.
`include "csw_assert.svh"

module csw_slice_decide
  import csw_pkg::*;
#(
    parameter int unsigned SLICE      = 0,
    parameter int unsigned FLIT_W     = 512,
    parameter int unsigned NUM_AGENTS = 16,
    parameter int unsigned SET_W      = 11,
    parameter int unsigned TAG_W      = ADDR_W - SLICE_W - SET_W,
    parameter int unsigned WAY_W      = 1 + TAG_W + NUM_AGENTS + SF_RANK_W
) (
    // Operation and configuration
    input  slice_op_t                     op_i,
    input  logic                          agent_ok_i,
    input  logic       [     AGENT_W-1:0] agent_i,
    input  logic       [  NUM_AGENTS-1:0] configured_i,
    input  logic                          bcast_i,
    // Row from the check stage
    input  logic       [SF_WAYS-1:0][WAY_W-1:0] ways_i,
    input  logic                          fix_i,
    input  logic                          uncorr_i,
    input  logic                          hit_i,
    input  logic       [    SF_WAY_W-1:0] hit_way_i,
    input  logic                          victim_ok_i,
    input  logic       [    SF_WAY_W-1:0] victim_way_i,
    // Tracker entries from the check stage
    input  logic                          blk_valid_i,
    input  trk_entry_t                    blk_entry_i,
    input  logic                          tgt_found_i,
    input  logic       [   TRK_IDX_W-1:0] tgt_idx_i,
    input  logic       [   TRK_GEN_W-1:0] tgt_gen_i,
    input  trk_entry_t                    tgt_entry_i,
    input  trk_cold_t                     tgt_cold_i,
    input  logic                          tgt_expired_i,
    // Free tracker entry, now
    input  logic                          free_any_i,
    input  logic                          free_req_i,
    input  logic       [   TRK_IDX_W-1:0] free_idx_i,
    input  logic       [   TRK_GEN_W-1:0] free_gen_i,
    // Row write
    output logic                          row_write_o,
    output logic       [SF_WAYS-1:0][WAY_W-1:0] row_ways_o,
    // Tracker changes
    output logic                          alloc_o,
    output trk_entry_t                    alloc_entry_o,
    output trk_cold_t                     alloc_cold_o,
    output logic                          upd_o,
    output trk_entry_t                    upd_entry_o,
    output trk_cold_t                     upd_cold_o,
    output logic                          close_o,
    // Pending table
    output logic                          park_o,
    output logic                          park_any_o,
    output logic       [   TRK_IDX_W-1:0] park_wait_o,
    output logic                          done_o,
    output logic                          wake_o,
    output logic                          wake_any_o,
    // Queues and engine
    output slice_rel_t                    rel_o,
    output gen_msg_t                      gen_o,
    output mc_load_t                      mc_load_o,
    output mc_cancel_t                    mc_cancel_o,
    // Timeouts
    output err_evt_t                      tmo_evt_o,
    output logic                          bi_timeout_o
);

  typedef struct packed {
    logic                  valid;
    logic [TAG_W-1:0]      tag;
    logic [NUM_AGENTS-1:0] sharers;
    logic [SF_RANK_W-1:0]  rank;
  } way_t;

  localparam int unsigned LINE_FLITS = LINE_BITS / FLIT_W;

  // Row helpers
  way_t [SF_WAYS-1:0] ways;
  assign ways = ways_i;

  function automatic way_t [SF_WAYS-1:0] touch(way_t [SF_WAYS-1:0] row,
                                               logic [SF_WAY_W-1:0] way);
    way_t [SF_WAYS-1:0] result;
    result = row;
    for (int unsigned w = 0; w < SF_WAYS; w++) begin
      if (row[w].rank < row[way].rank) begin
        result[w].rank = row[w].rank + 1'b1;
      end
    end
    result[way].rank = '0;
    return result;
  endfunction

  logic [LINE_W-1:0] line;
  logic [SET_W-1:0] set;
  logic [TAG_W-1:0] tag;
  logic [NUM_AGENTS-1:0] agent_bit;
  way_t hit_way;
  way_t victim;
  logic [NUM_AGENTS-1:0] victim_live;
  logic is_inval;

  assign line      = op_i.hdr.addr[ADDR_W-1:SLICE_W];
  assign set       = op_i.hdr.addr[SLICE_W+:SET_W];
  assign tag       = op_i.hdr.addr[ADDR_W-1-:TAG_W];
  assign agent_bit = agent_ok_i ? NUM_AGENTS'(1) << agent_i : '0;
  assign hit_way   = ways[hit_way_i];
  assign victim    = ways[victim_way_i];
  assign victim_live = victim.sharers & configured_i;
  assign is_inval  = op_i.hdr.opcode inside {OP_RSP_I, OP_RSP_I_DATA};

  // Tags of the answers and of the slice's own timeout work
  logic [TRK_GEN_W-1:0] answer_gen;
  logic tag_ok;
  logic count_ok;
  logic bi_ok;
  logic tmo_ok;
  logic complete_ok;
  logic req_txn_match;

  assign answer_gen  = op_i.hdr.agent_mask[TRK_IDX_W+:TRK_GEN_W];
  assign tag_ok      = tgt_found_i && agent_ok_i && tgt_gen_i == answer_gen &&
      tgt_entry_i.line == line && tgt_entry_i.waiting[agent_i];
  assign count_ok    = tag_ok && tgt_entry_i.kind != TRK_BI;
  assign bi_ok       = tag_ok && tgt_entry_i.kind == TRK_BI;
  assign tmo_ok      = tgt_found_i && tgt_expired_i && tgt_entry_i.line == line &&
      tgt_gen_i == op_i.entry_gen;
  assign req_txn_match = tgt_cold_i.req_txn == op_i.hdr.txn_id;
  assign complete_ok = blk_valid_i && agent_ok_i && blk_entry_i.kind == TRK_REQ &&
      blk_entry_i.req_agent == agent_i && req_txn_match;

  // Snoop targets. A row with an uncorrectable way may have lost sharers, so
  // the snoop that finds it goes to everyone, as in broadcast mode.
  logic [NUM_AGENTS-1:0] requester_bit;
  logic [NUM_AGENTS-1:0] targets;
  logic [NUM_AGENTS-1:0] holder_bit;
  logic blk_is_req;
  logic snoop_join;
  logic snoop_parks;

  assign requester_bit = agent_bit;
  assign blk_is_req    = blk_valid_i && blk_entry_i.kind == TRK_REQ;
  assign holder_bit    = blk_is_req ? NUM_AGENTS'(1) << blk_entry_i.req_agent : '0;
  assign targets       = (bcast_i || uncorr_i) ? (configured_i & ~requester_bit) :
      (hit_i ? (hit_way.sharers & configured_i & ~requester_bit) : '0);
  // The txn_id match keeps the late snoop of a read that timed out from
  // joining the requester's next read of the line
  assign snoop_join    = blk_is_req && agent_ok_i && blk_entry_i.req_agent == agent_i &&
      req_txn_match && !blk_entry_i.own_snoop;
  assign snoop_parks   = blk_valid_i && (blk_entry_i.kind == TRK_BI ||
      (blk_entry_i.own_snoop && !blk_entry_i.completed));

  // Generated messages
  function automatic hdr_t switch_hdr(opcode_e opcode, logic [NODE_W-1:0] dst,
                                      logic [TXN_W-1:0] txn, logic [ADDR_W-1:0] addr,
                                      logic [NODE_W-1:0] orig);
    hdr_t hdr;
    hdr         = '0;
    hdr.opcode  = opcode;
    hdr.dst_id  = dst;
    hdr.src_id  = NODE_SWITCH;
    hdr.txn_id  = txn;
    hdr.addr    = addr;
    hdr.orig_id = orig;
    return hdr;
  endfunction

  logic [ADDR_W-1:0] victim_addr;
  logic [MAX_AGENTS-1:0] free_tag;
  logic [MAX_AGENTS-1:0] tgt_tag;

  assign victim_addr = {victim.tag, set, SLICE_W'(SLICE)};
  assign free_tag    = {free_gen_i, free_idx_i};
  assign tgt_tag     = {tgt_gen_i, tgt_idx_i};

  always_comb begin
    way_t [SF_WAYS-1:0] row;
    trk_entry_t entry;
    trk_entry_t fresh;
    trk_cold_t cold;
    trk_cold_t fresh_cold;
    logic [NUM_AGENTS-1:0] waiting;
    logic [NUM_AGENTS-1:0] covered;
    logic [SF_WAY_W-1:0] way;
    hdr_t snoop_hdr;

    covered = configured_i & ~targets;
    way     = hit_i ? hit_way_i : victim_way_i;

    snoop_hdr         = '0;
    snoop_hdr.opcode  = op_i.hdr.opcode;
    snoop_hdr.src_id  = op_i.hdr.src_id;
    snoop_hdr.txn_id  = op_i.hdr.txn_id;
    snoop_hdr.addr    = op_i.hdr.addr;
    snoop_hdr.orig_id = op_i.hdr.orig_id;

    row          = ways;
    row_write_o  = fix_i;
    alloc_o      = 1'b0;
    upd_o        = 1'b0;
    close_o      = 1'b0;
    park_o       = 1'b0;
    park_any_o   = 1'b0;
    park_wait_o  = tgt_idx_i;
    done_o       = 1'b0;
    wake_o       = 1'b0;
    rel_o        = '0;
    gen_o        = '0;
    mc_load_o    = '0;
    mc_cancel_o  = '0;
    tmo_evt_o    = '0;
    bi_timeout_o = 1'b0;
    entry        = tgt_entry_i;
    cold         = tgt_cold_i;
    fresh_cold   = '0;
    waiting      = tgt_entry_i.waiting[NUM_AGENTS-1:0];

    fresh           = '0;
    fresh.line      = line;
    fresh.req_agent = agent_i;

    rel_o.port = op_i.port;
    rel_o.slot = op_i.slot;
    rel_o.gen  = op_i.gen;

    unique case (op_i.kind)

      SOP_LOOKUP: begin
        if (!agent_ok_i) begin
          rel_o.valid = 1'b1;
        end else if (tgt_found_i) begin
          // A REQ or BI entry on the line, or one still waiting for us
          park_o = 1'b1;
        end else if (hit_i || (victim_ok_i && (!victim.valid || victim_live == '0))) begin
          if (!free_req_i) begin
            park_o     = 1'b1;
            park_any_o = 1'b1;
          end else begin
            if (hit_i) begin
              row[way].sharers = row[way].sharers | agent_bit;
            end else begin
              row[way].valid   = 1'b1;
              row[way].tag     = tag;
              row[way].sharers = agent_bit;
            end
            row             = touch(row, way);
            row_write_o     = 1'b1;
            alloc_o         = 1'b1;
            fresh.kind      = TRK_REQ;
            fresh.way       = way;
            fresh.way_valid = 1'b1;
            fresh_cold.req_node = op_i.hdr.src_id;
            fresh_cold.req_txn  = op_i.hdr.txn_id;
            rel_o.valid     = 1'b1;
          end
        end else if (!victim_ok_i || !free_any_i) begin
          // Every way locked, or no entry for the back-invalidation
          park_o     = 1'b1;
          park_any_o = 1'b1;
        end else begin
          alloc_o                  = 1'b1;
          fresh.kind               = TRK_BI;
          fresh.line               = victim_addr[ADDR_W-1:SLICE_W];
          fresh.way                = victim_way_i;
          fresh.way_valid          = 1'b1;
          fresh_cold.snp_opcode    = OP_BI_SNP;
          fresh_cold.snp_src       = NODE_SWITCH;
          fresh_cold.snp_orig      = NODE_SWITCH;
          fresh_cold.snp_txn       = TXN_W'(free_idx_i);
          fresh.waiting            = MAX_AGENTS'(victim_live);
          mc_load_o.valid          = 1'b1;
          mc_load_o.entry          = free_idx_i;
          mc_load_o.targets        = MAX_AGENTS'(victim_live);
          mc_load_o.hdr            = switch_hdr(OP_BI_SNP, '0, fresh_cold.snp_txn, victim_addr,
                                                NODE_SWITCH);
          mc_load_o.hdr.agent_mask = free_tag;
          park_o                   = 1'b1;
          park_wait_o              = free_idx_i;
        end
        done_o = op_i.retry && rel_o.valid;
      end

      SOP_SNOOP: begin
        if (snoop_parks) begin
          park_o = 1'b1;
        end else if (!snoop_join && targets != '0 && !free_any_i) begin
          park_o     = 1'b1;
          park_any_o = 1'b1;
        end else begin
          if (covered != '0) begin
            gen_o.valid = 1'b1;
            gen_o.cls   = CLS_RSP;
            gen_o.hdr   = switch_hdr(OP_RSP_FLT, op_i.hdr.src_id, op_i.hdr.txn_id,
                                     op_i.hdr.addr, op_i.hdr.orig_id);
            gen_o.hdr.agent_mask = MAX_AGENTS'(covered);
          end
          if (snoop_join) begin
            upd_o                = 1'b1;
            entry.own_snoop      = 1'b1;
            cold.snp_opcode      = op_i.hdr.opcode;
            cold.snp_src         = op_i.hdr.src_id;
            cold.snp_txn         = op_i.hdr.txn_id;
            cold.snp_orig        = op_i.hdr.orig_id;
            entry.waiting        = entry.waiting | MAX_AGENTS'(targets);
            mc_load_o.entry      = tgt_idx_i;
            snoop_hdr.agent_mask = tgt_tag;
          end else if (targets != '0) begin
            alloc_o              = 1'b1;
            fresh.kind           = TRK_SNP;
            fresh.way            = hit_way_i;
            fresh.way_valid      = hit_i;
            fresh_cold.snp_opcode = op_i.hdr.opcode;
            fresh_cold.snp_src    = op_i.hdr.src_id;
            fresh_cold.snp_txn    = op_i.hdr.txn_id;
            fresh_cold.snp_orig   = op_i.hdr.orig_id;
            fresh.waiting        = MAX_AGENTS'(targets);
            fresh_cold.keep      = MAX_AGENTS'(targets & holder_bit);
            mc_load_o.entry      = free_idx_i;
            snoop_hdr.agent_mask = free_tag;
          end
          mc_load_o.valid   = targets != '0;
          mc_load_o.targets = MAX_AGENTS'(targets);
          mc_load_o.hdr     = snoop_hdr;
          done_o            = op_i.retry;
        end
      end

      SOP_COUNT: begin
        // The held answer is forwarded if it counts, and dropped if late
        rel_o.valid = 1'b1;
        rel_o.drop  = !count_ok;
        if (count_ok) begin
          waiting = waiting & ~agent_bit;
          if (is_inval && hit_i && !tgt_cold_i.keep[agent_i] &&
              !(blk_is_req && blk_entry_i.req_agent == agent_i)) begin
            row[hit_way_i].sharers = row[hit_way_i].sharers & ~agent_bit;
            row_write_o = 1'b1;
          end
          upd_o         = 1'b1;
          entry.waiting = MAX_AGENTS'(waiting);
          close_o       = waiting == '0 && (entry.kind != TRK_REQ || entry.completed);
        end
      end

      SOP_COMPLETE: begin
        if (complete_ok) begin
          upd_o           = 1'b1;
          entry.completed = 1'b1;
          close_o         = waiting == '0;
          wake_o          = 1'b1;
        end
      end

      SOP_EVICT_DONE: begin
        if (hit_i && agent_ok_i) begin
          row[hit_way_i].sharers = row[hit_way_i].sharers & ~agent_bit;
          row_write_o = 1'b1;
        end
        rel_o.valid = 1'b1;
      end

      SOP_BI_RSP: begin
        if (bi_ok) begin
          waiting       = waiting & ~agent_bit;
          upd_o         = 1'b1;
          entry.waiting = MAX_AGENTS'(waiting);
          close_o       = waiting == '0;
          if (close_o && entry.way_valid && hit_i) begin
            row[hit_way_i].valid   = 1'b0;
            row[hit_way_i].sharers = '0;
            row_write_o = 1'b1;
          end
        end
      end

      SOP_TIMEOUT: begin
        if (tmo_ok) begin
          upd_o             = 1'b1;
          tmo_evt_o.valid   = 1'b1;
          tmo_evt_o.etype   = ERR_TRK_TIMEOUT;
          tmo_evt_o.hdr     = switch_hdr(cold.snp_opcode, cold.snp_src, cold.snp_txn,
                                         op_i.hdr.addr, cold.snp_orig);
          mc_cancel_o.valid = waiting != '0;
          mc_cancel_o.entry = tgt_idx_i;
          unique case (entry.kind)
            TRK_REQ: begin
              if (!entry.own_snoop) begin
                // The home has not snooped, so the requester is answered
                gen_o.valid      = 1'b1;
                gen_o.cls        = CLS_DAT;
                gen_o.hdr        = switch_hdr(OP_DATA_ERR, cold.req_node, cold.req_txn,
                                              op_i.hdr.addr, '0);
                gen_o.hdr.len    = LEN_W'(LINE_FLITS);
                gen_o.hdr.status = ST_TIMEOUT;
                tmo_evt_o.hdr    = gen_o.hdr;
                close_o          = 1'b1;
              end else begin
                // Still owed a Complete, the entry stays until it comes
                close_o = entry.completed;
              end
            end
            TRK_BI: begin
              bi_timeout_o = 1'b1;
              close_o      = 1'b1;
              if (entry.way_valid && hit_i) begin
                row[hit_way_i].valid   = 1'b0;
                row[hit_way_i].sharers = '0;
                row_write_o = 1'b1;
              end
            end
            default: begin
              close_o = 1'b1;
            end
          endcase
          if ((entry.kind == TRK_SNP || (entry.kind == TRK_REQ && entry.own_snoop)) &&
              waiting != '0) begin
            gen_o.valid          = 1'b1;
            gen_o.cls            = CLS_RSP;
            gen_o.hdr            = switch_hdr(OP_RSP_ERR, cold.snp_src, cold.snp_txn,
                                              op_i.hdr.addr, cold.snp_orig);
            gen_o.hdr.status     = ST_TIMEOUT;
            gen_o.hdr.agent_mask = MAX_AGENTS'(waiting);
          end
          entry.waiting = '0;
        end
      end

      default: begin
      end

    endcase

    // Every close wakes the operations parked on the entry or on any close
    wake_o        = wake_o || close_o;
    wake_any_o    = close_o;
    row_ways_o    = row;
    alloc_entry_o = fresh;
    alloc_cold_o  = fresh_cold;
    upd_entry_o   = entry;
    upd_cold_o    = cold;
  end

  // The snoop's own fields and the block entry's counters are not needed here
  logic unused_inputs;
  assign unused_inputs = ^{blk_entry_i, op_i, hit_way, victim};

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, WAY_W == 1 + TAG_W + NUM_AGENTS + SF_RANK_W)

endmodule
