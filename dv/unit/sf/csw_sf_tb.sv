// Unit testbench of csw_slice_core with its own model of the slice

module csw_sf_tb
  import csw_pkg::*;
#(
    parameter int unsigned SLICE      = 1,
    parameter int unsigned FLIT_W     = 512,
    parameter int unsigned SF_ENTRIES = 131072,
    parameter int unsigned NUM_AGENTS = 16
);

  localparam int SETS = SF_ENTRIES / NUM_SLICES / SF_WAYS;
  localparam int MAX_ERRORS = 20;
  localparam int SETTLE = 24;
  localparam int NODE_BASE = 8;
  localparam int HOME = 50;

  `include "csw_sf_model.svh"

  logic          clk;
  logic          rst_n;
  coh_op_t       upd_op;
  coh_op_t       snp_op;
  coh_op_t       lkp_op;
  logic          upd_ready;
  logic          snp_ready;
  logic          lkp_ready;
  agent_cfg_t    [MAX_AGENTS-1:0] agent_cfg;
  logic          sf_bcast;
  logic          sf_init;
  logic          sf_init_done;
  logic          sf_uncorr;
  logic          sf_bi_timeout;
  logic [15:0]   trk_timeout;
  err_evt_t      err_evt;
  slice_rel_t    rel;
  logic          rel_ready;
  mc_load_t      mc_load;
  mc_cancel_t    mc_cancel;
  gen_msg_t      gen;
  logic          gen_ready;

  csw_slice_core #(
      .SLICE     (SLICE),
      .FLIT_W    (FLIT_W),
      .SF_ENTRIES(SF_ENTRIES),
      .NUM_AGENTS(NUM_AGENTS)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .upd_op_i       (upd_op),
      .upd_ready_o    (upd_ready),
      .snp_op_i       (snp_op),
      .snp_ready_o    (snp_ready),
      .lkp_op_i       (lkp_op),
      .lkp_ready_o    (lkp_ready),
      .agent_cfg_i    (agent_cfg),
      .sf_bcast_i     (sf_bcast),
      .sf_init_i      (sf_init),
      .sf_init_done_o (sf_init_done),
      .sf_uncorr_o    (sf_uncorr),
      .sf_bi_timeout_o(sf_bi_timeout),
      .trk_timeout_i  (trk_timeout),
      .err_evt_o      (err_evt),
      .rel_o          (rel),
      .rel_ready_i    (rel_ready),
      .mc_load_o      (mc_load),
      .mc_cancel_o    (mc_cancel),
      .gen_o          (gen),
      .gen_ready_i    (gen_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string   test_name;
  int      seed;
  int      errors;
  longint  cyc;
  bit      trace;
  int      checked_rel;
  int      checked_gen;
  int      checked_mc;
  sf_model model;

  // Inputs waiting to be offered, per queue
  coh_op_t upd_q[$];
  coh_op_t snp_q[$];
  coh_op_t lkp_q[$];
  longint  lkp_accept_at[$];
  longint  snp_accept_at[$];
  longint  upd_accept_at[$];

  // What the core did
  slice_rel_t    obs_rel[$];
  gen_msg_t      obs_gen[$];
  mc_load_t      obs_mc[$];
  err_evt_t      obs_err[$];
  int            uncorr_pulses;
  int            bi_timeout_pulses;
  longint        last_activity;
  longint        rel_at[$];
  longint        gen_at[$];

  // Multicast engine: copies not yet sent, per entry, and stalled agents
  bit [MAX_AGENTS-1:0] mc_left[int];
  bit [MAX_AGENTS-1:0] mc_stalled;
  hdr_t                mc_hdr[int];
  mc_load_t            bi_seen[$];
  // Tag of each snoop's entry as its copies carry it, by snoop txn_id, for
  // the answers to echo
  logic [MAX_AGENTS-1:0] snoop_tag[int];
  int                  rel_backpressure;
  int                  gen_backpressure;

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s cycle %0d: %s", test_name, cyc, text);
    if (errors == MAX_ERRORS) $display("ERROR %s: error limit reached", test_name);
  endtask

  // Lines of this slice
  function automatic longint line_of(int set, int tag);
    return ((longint'(tag) * SETS + set) * NUM_SLICES) + SLICE;
  endfunction

  function automatic int node_of(int agent);
    return NODE_BASE + agent;
  endfunction

  function automatic coh_op_t make_op(cop_e kind, longint line, int src, int dst, int txn,
                                      opcode_e opcode = OP_RD_SHARED, int orig = 0);
    coh_op_t op = '0;
    op.valid = 1'b1;
    op.kind = kind;
    op.port = 5'($urandom_range(0, 15));
    op.slot = 6'($urandom_range(0, 63));
    op.gen = 1'($urandom_range(0, 1));
    op.hdr.opcode = opcode;
    op.hdr.addr = line;
    op.hdr.src_id = src;
    op.hdr.dst_id = dst;
    op.hdr.txn_id = txn;
    op.hdr.orig_id = orig;
    return op;
  endfunction

  // Operations as the ports make them, each also applied to the model
  task automatic put(coh_op_t op, bit to_model = 1'b1);
    case (op.kind)
      COP_LOOKUP: lkp_q.push_back(op);
      COP_SNOOP:  snp_q.push_back(op);
      default:    upd_q.push_back(op);
    endcase
    if (to_model) model.apply(op);
  endtask

  task automatic read_line(int agent, longint line, int txn);
    put(make_op(COP_LOOKUP, line, node_of(agent), HOME, txn, OP_RD_SHARED));
  endtask

  task automatic home_snoop(opcode_e opcode, longint line, int orig, int txn,
                            bit to_model = 1'b1);
    put(make_op(COP_SNOOP, line, HOME, NODE_BCAST, txn, opcode, orig), to_model);
  endtask

  task automatic answer(opcode_e opcode, int agent, longint line, int orig, int txn);
    coh_op_t op = make_op(COP_COUNT, line, node_of(agent), HOME, txn, opcode, orig);
    if (snoop_tag.exists(txn)) op.hdr.agent_mask = snoop_tag[txn];
    op.hdr.mcast = 1'b1;
    put(op);
  endtask

  task automatic completed(int agent, longint line, int txn);
    put(make_op(COP_COMPLETE, line, HOME, node_of(agent), txn, OP_CMP_DATA));
  endtask

  task automatic evicted(int agent, longint line, int txn);
    put(make_op(COP_EVICT_DONE, line, HOME, node_of(agent), txn, OP_CMP));
  endtask

  // A read that is released, snooped, answered by every copy and completed.
  // Each step waits for the core, because the queues are served by priority.
  task automatic full_read(int agent, longint line, int txn);
    bit [MAX_AGENTS-1:0] targets;
    read_line(agent, line, txn);
    settle();
    targets = model.bcast ? model.configured() : model.sharers[line];
    targets[agent] = 1'b0;
    home_snoop(OP_SNP_SHARED, line, node_of(agent), txn);
    settle();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (targets[a]) answer(OP_RSP_S, a, line, node_of(agent), txn);
    end
    completed(agent, line, txn);
    settle();
  endtask

  // Answers to every BI_SNP seen, from every target
  task automatic answer_bi();
    foreach (bi_seen[i]) begin
      for (int a = 0; a < NUM_AGENTS; a++) begin
        if (bi_seen[i].targets[a]) begin
          coh_op_t op = make_op(COP_BI_RSP, bi_seen[i].hdr.addr, node_of(a), NODE_SWITCH,
                                int'(bi_seen[i].hdr.txn_id), OP_BI_RSP);
          op.hdr.agent_mask = bi_seen[i].hdr.agent_mask;
          put(op);
        end
      end
    end
    bi_seen.delete();
  endtask

  // Inputs one time unit after the edge, checks at the edge
  always @(posedge clk) begin
    cyc++;
    if (rst_n) begin
      if (trace && upd_op.valid && upd_ready) $display("[%0d] upd %s %s", cyc, upd_op.kind.name(), op_str(upd_op.hdr));
      if (trace && snp_op.valid && snp_ready) $display("[%0d] snp %s", cyc, op_str(snp_op.hdr));
      if (trace && lkp_op.valid && lkp_ready) $display("[%0d] lkp port %0d slot %0d %s", cyc, lkp_op.port, lkp_op.slot, op_str(lkp_op.hdr));
      if (trace && rel.valid && rel_ready) $display("[%0d] rel port %0d slot %0d", cyc, rel.port, rel.slot);
      if (trace && gen.valid && gen_ready) $display("[%0d] gen %s", cyc, op_str(gen.hdr));
      if (trace && mc_load.valid) $display("[%0d] mc entry %0d targets %0h %s", cyc, mc_load.entry, mc_load.targets, op_str(mc_load.hdr));
      if (upd_op.valid && upd_ready) begin
        void'(upd_q.pop_front());
        upd_accept_at.push_back(cyc);
        last_activity = cyc;
      end
      if (snp_op.valid && snp_ready) begin
        void'(snp_q.pop_front());
        snp_accept_at.push_back(cyc);
        last_activity = cyc;
      end
      if (lkp_op.valid && lkp_ready) begin
        void'(lkp_q.pop_front());
        lkp_accept_at.push_back(cyc);
        last_activity = cyc;
      end
      if (rel.valid && rel_ready) begin
        obs_rel.push_back(rel);
        rel_at.push_back(cyc);
        last_activity = cyc;
      end
      if (gen.valid && gen_ready) begin
        obs_gen.push_back(gen);
        gen_at.push_back(cyc);
        last_activity = cyc;
      end
      if (mc_load.valid) begin
        obs_mc.push_back(mc_load);
        if (mc_left.exists(int'(mc_load.entry)) && mc_left[int'(mc_load.entry)] != '0) begin
          fail($sformatf("entry %0d loaded again with copies still pending", mc_load.entry));
        end
        mc_left[int'(mc_load.entry)] = mc_load.targets;
        mc_hdr[int'(mc_load.entry)] = mc_load.hdr;
        last_activity = cyc;
      end
      if (mc_cancel.valid) begin
        mc_left[int'(mc_cancel.entry)] = '0;
        last_activity = cyc;
      end
      if (err_evt.valid) begin
        obs_err.push_back(err_evt);
        last_activity = cyc;
      end
      if (sf_uncorr) uncorr_pulses++;
      if (sf_bi_timeout) bi_timeout_pulses++;
    end

    // Engine: copies leave unless their agent is stalled
    foreach (mc_left[e]) mc_left[e] &= mc_stalled;
    #1;
    upd_op = (upd_q.size() != 0) ? upd_q[0] : '0;
    snp_op = (snp_q.size() != 0) ? snp_q[0] : '0;
    lkp_op = (lkp_q.size() != 0) ? lkp_q[0] : '0;
    rel_ready = rel_backpressure == 0 || $urandom_range(0, 99) >= rel_backpressure;
    gen_ready = gen_backpressure == 0 || $urandom_range(0, 99) >= gen_backpressure;
  end

  // Wait until nothing is offered and nothing came out for a while
  task automatic settle(int limit = 4000);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((upd_q.size() != 0 || snp_q.size() != 0 || lkp_q.size() != 0 ||
                cyc - last_activity < SETTLE) && waited < limit);
    if (waited >= limit) fail($sformatf("core not idle after %0d cycles (%0d %0d %0d queued)", limit,
                                        upd_q.size(), snp_q.size(), lkp_q.size()));
    compare();
  endtask

  function automatic string op_str(hdr_t h);
    return $sformatf("%s dst=%0d src=%0d txn=%0h addr=%0h orig=%0d mask=%0h st=%0d len=%0d",
                     h.opcode.name(), h.dst_id, h.src_id, h.txn_id, h.addr, h.orig_id,
                     h.agent_mask, h.status, h.len);
  endfunction

  // Everything the model expects, in any order, and nothing else
  task automatic compare();
    foreach (model.exp_rel[i]) begin
      bit found = 1'b0;
      foreach (obs_rel[k]) begin
        if (obs_rel[k].port == model.exp_rel[i].port && obs_rel[k].slot == model.exp_rel[i].slot &&
            obs_rel[k].gen == model.exp_rel[i].gen && obs_rel[k].drop == model.exp_rel[i].drop) begin
          obs_rel.delete(k);
          found = 1'b1;
          checked_rel++;
          break;
        end
      end
      if (!found) fail($sformatf("release of port %0d slot %0d drop %0d missing",
                                 model.exp_rel[i].port, model.exp_rel[i].slot,
                                 model.exp_rel[i].drop));
    end
    foreach (obs_rel[k]) fail($sformatf("unexpected release of port %0d slot %0d drop %0d",
                                        obs_rel[k].port, obs_rel[k].slot, obs_rel[k].drop));
    foreach (model.exp_gen[i]) begin
      bit found = 1'b0;
      foreach (obs_gen[k]) begin
        if (obs_gen[k].hdr == model.exp_gen[i].hdr && obs_gen[k].cls == model.exp_gen[i].cls) begin
          obs_gen.delete(k);
          found = 1'b1;
          checked_gen++;
          break;
        end
      end
      if (!found) fail($sformatf("generated response missing: %s", op_str(model.exp_gen[i].hdr)));
    end
    foreach (obs_gen[k]) fail($sformatf("unexpected generated response: %s", op_str(obs_gen[k].hdr)));
    foreach (model.exp_mc[i]) begin
      mc_load_t want = model.exp_mc[i];
      bit       found = 1'b0;
      foreach (obs_mc[k]) begin
        mc_load_t seen = obs_mc[k];
        hdr_t     h = '0;
        if (seen.targets != want.targets || seen.hdr.opcode != want.hdr.opcode ||
            seen.hdr.addr != want.hdr.addr) continue;
        if (seen.hdr.agent_mask[TRK_IDX_W-1:0] != seen.entry) begin
          fail($sformatf("load of entry %0d carries tag %0h", seen.entry, seen.hdr.agent_mask));
        end
        if (want.hdr.opcode == OP_BI_SNP) begin
          if (seen.hdr.txn_id[TRK_IDX_W-1:0] != seen.entry || seen.hdr.src_id != NODE_SWITCH ||
              seen.hdr.orig_id != NODE_SWITCH) begin
            fail($sformatf("BI_SNP of entry %0d with header %s", seen.entry, op_str(seen.hdr)));
          end
          model.exp_mc_entry[i].dut_idx = int'(seen.entry);
          bi_seen.push_back(seen);
        end else if (seen.hdr.src_id != want.hdr.src_id || seen.hdr.txn_id != want.hdr.txn_id ||
                     seen.hdr.orig_id != want.hdr.orig_id) begin
          continue;
        end else begin
          snoop_tag[int'(seen.hdr.txn_id)] = seen.hdr.agent_mask;
        end
        obs_mc.delete(k);
        found = 1'b1;
        checked_mc++;
        break;
      end
      if (!found) fail($sformatf("multicast load missing: targets %0h %s", want.targets,
                                 op_str(want.hdr)));
    end
    foreach (obs_mc[k]) fail($sformatf("unexpected multicast load: entry %0d targets %0h %s",
                                       obs_mc[k].entry, obs_mc[k].targets, op_str(obs_mc[k].hdr)));
    model.exp_rel.delete();
    model.exp_gen.delete();
    model.exp_mc.delete();
    model.exp_mc_entry.delete();
    obs_rel.delete();
    obs_gen.delete();
    obs_mc.delete();
  endtask

  // Wait for the core without comparing, for steps whose order is free
  task automatic wait_idle(int limit = 4000);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while ((upd_q.size() != 0 || snp_q.size() != 0 || lkp_q.size() != 0 ||
                cyc - last_activity < SETTLE) && waited < limit);
  endtask

  task automatic expect_no_errors();
    foreach (obs_err[i]) fail($sformatf("error event type %0d", obs_err[i].etype));
    obs_err.delete();
  endtask

  task automatic wait_init_done(int limit);
    int waited = 0;
    while (!sf_init_done && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (!sf_init_done) fail($sformatf("init_done not set after %0d cycles", limit));
  endtask

  // Tests
  // Sweep after reset and after sf_init: nothing accepted until it is done
  task automatic test_sweep();
    longint  start = cyc;
    longint  took;
    coh_op_t early = make_op(COP_LOOKUP, line_of(1, 1), node_of(0), HOME, 1);
    lkp_q.push_back(early);
    while (!sf_init_done && cyc - start < 4 * SETS) begin
      @(posedge clk);
      if (lkp_q.size() == 0) begin
        fail("Lookup taken before the sweep was done");
        break;
      end
    end
    took = cyc - start;
    $display("sweep took %0d cycles for %0d sets", took, SETS);
    if (!sf_init_done) fail("sweep did not finish");
    if (took < SETS / 2) fail($sformatf("sweep of %0d sets took only %0d cycles", SETS, took));
    model.apply(early);
    settle();
    completed(0, line_of(1, 1), 1);
    settle();
    full_read(1, line_of(2, 1), 2);
    // A second sweep forgets the line: a snoop then finds no sharer
    @(posedge clk);
    #1 sf_init = 1'b1;
    @(posedge clk);
    #1 sf_init = 1'b0;
    @(posedge clk);
    if (sf_init_done) fail("init_done still set after sf_init");
    wait_init_done(4 * SETS);
    model.sweep();
    home_snoop(OP_SNP_INV, line_of(2, 1), 99, 7);
    settle();
  endtask

  // A sweep asked for while rows still wait in a write buffer: ten Lookups
  // of one agent to sets of one sub-bank fill its buffer, and the sweep must
  // still leave every line forgotten, so the I/O snoops afterwards find no
  // sharer. The sweep must also end within its stated time.
  task automatic test_sweep_buffered();
    longint start;
    longint took;
    int     buffered = 0;
    for (int i = 0; i < 10; i++) read_line(0, line_of(2 * i, 3), 200 + i);
    while (lkp_q.size() != 0) @(posedge clk);
    #1 sf_init = 1'b1;
    start = cyc;
    @(posedge clk);
    #1 sf_init = 1'b0;
    while (!sf_init_done && cyc - start < 4 * SETS) begin
      if ($countones(u_dut.wbuf_valid) > buffered) buffered = $countones(u_dut.wbuf_valid);
      @(posedge clk);
    end
    took = cyc - start;
    $display("sweep with %0d rows buffered took %0d cycles for %0d sets", buffered, took, SETS);
    if (buffered == 0) fail("no row was buffered when the sweep was asked for");
    if (!sf_init_done) fail("sweep did not finish");
    if (took > SETS / 2 + 18) fail($sformatf("sweep of %0d sets took %0d cycles", SETS, took));
    model.sweep();
    settle();
    for (int i = 0; i < 10; i++) begin
      home_snoop(OP_SNP_SHARED, line_of(2 * i, 3), node_of(0), 200 + i);
      settle();
      completed(0, line_of(2 * i, 3), 200 + i);
      settle();
      home_snoop(OP_SNP_INV, line_of(2 * i, 3), 99, 400 + i);
      settle();
    end
    expect_no_errors();
  endtask

  // Timeouts and retries wait for a sweep. A read whose home stays silent
  // falls due during the sweep, and a second read of its line parks behind
  // it. Neither the DATA_ERR nor the second release may come before
  // init_done, and both must come soon after it.
  task automatic test_sweep_timeout();
    longint  x = line_of(40, 5);
    coh_op_t first = make_op(COP_LOOKUP, x, node_of(0), HOME, 81);
    coh_op_t second = make_op(COP_LOOKUP, x, node_of(1 % NUM_AGENTS), HOME, 82);
    longint  start;
    longint  done_at = -1;
    longint  err_at = -1;
    longint  second_at = -1;
    #1 trk_timeout = 16'd1;
    lkp_q.push_back(first);
    while (lkp_q.size() != 0) @(posedge clk);
    lkp_q.push_back(second);
    while (lkp_q.size() != 0) @(posedge clk);
    repeat (6) @(posedge clk);
    #1 sf_init = 1'b1;
    start = cyc;
    @(posedge clk);
    #1 sf_init = 1'b0;
    while (cyc - start < 4 * SETS && (done_at < 0 || cyc - done_at < 100)) begin
      @(posedge clk);
      if (done_at < 0 && sf_init_done) done_at = cyc;
    end
    #1 trk_timeout = 16'd0;
    foreach (obs_gen[i]) begin
      if (obs_gen[i].hdr.opcode == OP_DATA_ERR && obs_gen[i].hdr.txn_id == 81 && err_at < 0) begin
        err_at = gen_at[i];
      end
    end
    foreach (obs_rel[i]) begin
      if (obs_rel[i].port == second.port && obs_rel[i].slot == second.slot) second_at = rel_at[i];
    end
    $display("sweep from cycle %0d to %0d, DATA_ERR in cycle %0d, parked read released in cycle %0d",
             start, done_at, err_at, second_at);
    if (done_at < 0) fail("sweep did not finish");
    if (err_at < 0 || err_at < done_at) fail("timeout not handled after the sweep");
    if (second_at < 0 || second_at < done_at) fail("parked read not retried after the sweep");
    if (err_at > done_at + 40 || second_at > done_at + 40) fail("timeout or retry late after the sweep");
    wait_idle();
    repeat (100) @(posedge clk);
    obs_rel.delete();
    obs_gen.delete();
    obs_mc.delete();
    obs_err.delete();
  endtask

  // Hits, misses and the LRU victim of a full set
  task automatic test_lookup();
    longint lines[$];
    for (int t = 0; t < SF_WAYS; t++) lines.push_back(line_of(5, 10 + t));
    foreach (lines[t]) full_read(t % NUM_AGENTS, lines[t], 10 + t);
    // Hits from other agents refresh ways 0 to 3, so way 4 is the victim
    for (int t = 0; t < 4; t++) full_read((t + 1) % NUM_AGENTS, lines[t], 40 + t);
    read_line(0, line_of(5, 30), 60);
    settle();
    answer_bi();
    settle();
    home_snoop(OP_SNP_SHARED, line_of(5, 30), node_of(0), 60);
    settle();
    completed(0, line_of(5, 30), 60);
    settle();
    // The victim's old sharer is no longer tracked
    home_snoop(OP_SNP_INV, lines[4], 99, 62);
    settle();
    expect_no_errors();
  endtask

  // Eviction of a line whose sharer is requesting it; the allocating
  // Lookup is held until every BI response is in
  task automatic test_capacity();
    longint lines[$];
    for (int t = 0; t < SF_WAYS; t++) lines.push_back(line_of(9, 20 + t));
    foreach (lines[t]) begin
      full_read(0, lines[t], 10 + t);
      full_read(1, lines[t], 30 + t);
    end
    // Agent 1 upgrades line 0 while agent 2 misses into the set
    read_line(2 % NUM_AGENTS, line_of(9, 60), 70);
    settle();
    put(make_op(COP_LOOKUP, lines[0], node_of(1), HOME, 71, OP_RD_OWN));
    settle();
    // One BI response is not enough
    if (bi_seen.size() != 1) fail($sformatf("%0d BI_SNP loads, expected 1", bi_seen.size()));
    begin
      mc_load_t bi = bi_seen[0];
      coh_op_t op = make_op(COP_BI_RSP, bi.hdr.addr, node_of(0), NODE_SWITCH,
                            int'(bi.hdr.txn_id), OP_BI_RSP);
      op.hdr.agent_mask = bi.hdr.agent_mask;
      put(op);
      settle();
      op = make_op(COP_BI_RSP, bi.hdr.addr, node_of(1), NODE_SWITCH, int'(bi.hdr.txn_id),
                   OP_BI_RSP);
      op.hdr.agent_mask = bi.hdr.agent_mask;
      put(op);
      bi_seen.delete();
    end
    // The two parked Lookups retry in either order, and the second one
    // evicts again; the outputs are compared once all is done
    wait_idle();
    foreach (obs_mc[i]) if (obs_mc[i].hdr.opcode == OP_BI_SNP) bi_seen.push_back(obs_mc[i]);
    answer_bi();
    settle();
    home_snoop(OP_SNP_SHARED, line_of(9, 60), node_of(2 % NUM_AGENTS), 70);
    settle();
    answer(OP_RSP_S, 0, line_of(9, 60), node_of(2 % NUM_AGENTS), 70);
    completed(2 % NUM_AGENTS, line_of(9, 60), 70);
    settle();
    // The upgrade allocated the line afresh
    home_snoop(OP_SNP_INV, lines[0], node_of(1), 71);
    settle();
    completed(1, lines[0], 71);
    settle();
    // A stale BI response of a closed entry is dropped
    put(make_op(COP_BI_RSP, lines[0], node_of(0), NODE_SWITCH, 0, OP_BI_RSP));
    settle();
    expect_no_errors();
  endtask

  // Same-line Lookups wait in the pending table, and the own-snoop rule
  task automatic test_pending();
    longint x = line_of(12, 3);
    read_line(0, x, 1);
    read_line(1, x, 2);
    settle();
    // Own snoop joins agent 0's entry; an I/O snoop then waits for Complete
    home_snoop(OP_SNP_SHARED, x, node_of(0), 1);
    home_snoop(OP_SNP_INV, x, 99, 11);
    settle();
    completed(0, x, 1);
    settle();
    answer(OP_RSP_I, 0, x, 99, 11);
    settle();
    home_snoop(OP_SNP_SHARED, x, node_of(1), 2);
    settle();
    completed(1, x, 2);
    settle();

    // A Complete that comes before the own snoop's answers lets the held
    // snoop go, and the reader keeps its bit through its RSP_I
    full_read(2 % NUM_AGENTS, line_of(13, 3), 20);
    read_line(0, line_of(13, 3), 21);
    settle();
    home_snoop(OP_SNP_SHARED, line_of(13, 3), node_of(0), 21);
    home_snoop(OP_SNP_INV, line_of(13, 3), 99, 23);
    settle();
    completed(0, line_of(13, 3), 21);
    settle();
    answer(OP_RSP_S, 2 % NUM_AGENTS, line_of(13, 3), node_of(0), 21);
    settle();
    answer(OP_RSP_I, 0, line_of(13, 3), 99, 23);
    answer(OP_RSP_I, 2 % NUM_AGENTS, line_of(13, 3), 99, 23);
    settle();
    home_snoop(OP_SNP_INV, line_of(13, 3), 98, 24);
    settle();
    expect_no_errors();
  endtask

  // Count with the keep mask, and a reader that waits for its own answer
  task automatic test_count();
    longint x = line_of(14, 4);
    full_read(0, x, 1);
    read_line(1, x, 2);
    settle();
    // I/O read: agent 1 has a read open and keeps its bit through RSP_I
    home_snoop(OP_SNP_CUR, x, 99, 20);
    settle();
    answer(OP_RSP_S, 0, x, 99, 20);
    answer(OP_RSP_I, 1, x, 99, 20);
    settle();
    home_snoop(OP_SNP_SHARED, x, node_of(1), 2);
    settle();
    answer(OP_RSP_S, 0, x, node_of(1), 2);
    completed(1, x, 2);
    settle();
    // Agent 0 evicts, but a snoop copy to it is still unanswered
    home_snoop(OP_SNP_CUR, x, 98, 22);
    settle();
    evicted(0, x, 3);
    read_line(0, x, 4);
    settle();
    answer(OP_RSP_I, 0, x, 98, 22);
    answer(OP_RSP_S, 1, x, 98, 22);
    settle();
    home_snoop(OP_SNP_SHARED, x, node_of(0), 4);
    settle();
    answer(OP_RSP_S, 1, x, node_of(0), 4);
    completed(0, x, 4);
    settle();
    home_snoop(OP_SNP_INV, x, 97, 24);
    settle();
    expect_no_errors();
  endtask

  // Evict done releases the held completion and clears the bit
  task automatic test_evict();
    longint x = line_of(16, 5);
    full_read(0, x, 1);
    full_read(1, x, 2);
    evicted(0, x, 3);
    evicted(1, x, 4);
    settle();
    home_snoop(OP_SNP_INV, x, 99, 5);
    settle();
    evicted(2 % NUM_AGENTS, line_of(17, 5), 6);
    settle();
    expect_no_errors();
  endtask

  // Broadcast mode and its exit
  task automatic test_bcast();
    longint x = line_of(18, 6);
    full_read(0, x, 1);
    #1 sf_bcast = 1'b1;
    model.bcast = 1'b1;
    home_snoop(OP_SNP_SHARED, line_of(19, 6), node_of(1), 10);
    settle();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (a != 1) answer(OP_RSP_I, a, line_of(19, 6), node_of(1), 10);
    end
    completed(1, line_of(19, 6), 0);
    settle();
    full_read(2 % NUM_AGENTS, line_of(20, 6), 11);
    #1 sf_bcast = 1'b0;
    model.bcast = 1'b0;
    home_snoop(OP_SNP_INV, line_of(20, 6), 99, 12);
    settle();
    expect_no_errors();
  endtask

  // Flip stored bits: one per way is corrected, two per way drop the way
  task automatic test_ecc();
    longint x = line_of(22, 7);
    full_read(0, x, 1);
    inject_row(22, 1);
    full_read(1, x, 2);
    if (obs_err.size() != 1 || obs_err[0].etype != ERR_SF_CORR) begin
      fail($sformatf("%0d error events after a single-bit error, expected one correctable",
                     obs_err.size()));
    end
    obs_err.delete();
    // The corrected row was written back: no further event
    full_read(2 % NUM_AGENTS, x, 3);
    expect_no_errors();
    // The snoop that finds the uncorrectable row no longer knows the
    // sharers, so it must reach every agent, as in broadcast mode; an
    // RSP_FLT for an agent that holds the line would leave it stale
    inject_row(22, 2);
    model.drop(x);
    model.bcast = 1'b1;
    home_snoop(OP_SNP_INV, x, 99, 4);
    model.bcast = 1'b0;
    settle();
    if (obs_err.size() != 1 || obs_err[0].etype != ERR_SF_UNCORR) begin
      fail($sformatf("%0d error events after a double-bit error, expected one uncorrectable",
                     obs_err.size()));
    end
    if (uncorr_pulses != 1) fail($sformatf("%0d sf_uncorr pulses, expected 1", uncorr_pulses));
    obs_err.delete();
    for (int a = 0; a < NUM_AGENTS; a++) answer(OP_RSP_I, a, x, 99, 4);
    settle();
    // The registers put the filter into broadcast mode
    #1 sf_bcast = 1'b1;
    model.bcast = 1'b1;
    full_read(0, x, 5);
    #1 sf_bcast = 1'b0;
    model.bcast = 1'b0;
    expect_no_errors();
  endtask

  // Tracker timeouts: a copy that cannot leave, and a BI that never ends
  task automatic test_timeout();
    longint  x = line_of(24, 8);
    coh_op_t parked;
    bit      found;
    full_read(0, x, 1);
    full_read(1, x, 2);
    mc_stalled = '0;
    mc_stalled[1] = 1'b1;
    // Entries load the timeout when they open
    #1 trk_timeout = 16'd16;
    home_snoop(OP_SNP_INV, x, 99, 3);
    settle();
    answer(OP_RSP_I, 0, x, 99, 3);
    settle();
    #1 trk_timeout = 16'd0;
    repeat (300) @(posedge clk);
    found = 1'b0;
    foreach (obs_gen[i]) begin
      if (obs_gen[i].hdr.opcode == OP_RSP_ERR && obs_gen[i].hdr.status == ST_TIMEOUT &&
          obs_gen[i].hdr.agent_mask == (32'h1 << 1) && obs_gen[i].hdr.txn_id == 3) found = 1'b1;
    end
    if (!found) fail("no RSP_ERR for the cancelled copy");
    if (obs_err.size() == 0 || obs_err[0].etype != ERR_TRK_TIMEOUT) fail("no tracker timeout logged");
    obs_gen.delete();
    obs_err.delete();
    model.cancel(x, 1);
    mc_stalled = '0;
    // The stalled agent's answer comes late: its tag no longer names an
    // open entry, so the verdict drops it
    answer(OP_RSP_I, 1, x, 99, 3);
    settle();

    // BI with a copy that cannot leave: BI timeout, and the Lookup goes on
    for (int t = 0; t < SF_WAYS; t++) full_read(1, line_of(26, 30 + t), 10 + t);
    mc_stalled[1] = 1'b1;
    #1 trk_timeout = 16'd4;
    parked = make_op(COP_LOOKUP, line_of(26, 90), node_of(0), HOME, 60);
    lkp_q.push_back(parked);
    repeat (300) @(posedge clk);
    if (bi_timeout_pulses == 0) fail("no BI timeout");
    found = 1'b0;
    foreach (obs_rel[i]) begin
      if (obs_rel[i].port == parked.port && obs_rel[i].slot == parked.slot) found = 1'b1;
    end
    if (!found) fail("Lookup held by a timed-out BI was not released");
    found = 1'b0;
    foreach (obs_err[i]) if (obs_err[i].etype == ERR_TRK_TIMEOUT) found = 1'b1;
    if (!found) fail("BI timeout not logged");
    obs_rel.delete();
    obs_gen.delete();
    obs_mc.delete();
    obs_err.delete();

    // A read whose home stays silent is answered with DATA_ERR
    mc_stalled = '0;
    parked = make_op(COP_LOOKUP, line_of(27, 91), node_of(2 % NUM_AGENTS), HOME, 77);
    lkp_q.push_back(parked);
    wait_idle();
    repeat (300) @(posedge clk);
    found = 1'b0;
    foreach (obs_gen[i]) begin
      hdr_t h = obs_gen[i].hdr;
      if (h.opcode == OP_DATA_ERR && h.status == ST_TIMEOUT && h.dst_id == node_of(2 % NUM_AGENTS) &&
          h.src_id == NODE_SWITCH && h.txn_id == 77 && h.addr == line_of(27, 91) &&
          h.len == 512 / FLIT_W && obs_gen[i].cls == CLS_DAT) found = 1'b1;
    end
    if (!found) fail("no DATA_ERR for the read of a silent home");
    obs_rel.delete();
    obs_gen.delete();
    obs_mc.delete();
    obs_err.delete();
  endtask

  // A read's home stays silent past the timeout, and its snoop for that
  // read arrives once the requester's next read of the line is open. The
  // late snoop is handled as any other snoop, and the next read's own snoop
  // still joins its entry, holds an I/O snoop until the Complete and is
  // answered.
  task automatic test_late_snoop(opcode_e second, longint x, int txn);
    int b = 1;
    bit found;
    full_read(b, x, txn);
    #1 trk_timeout = 16'd2;
    read_line(0, x, txn + 1);
    repeat (12) @(posedge clk);
    #1 trk_timeout = 16'd0;
    repeat (200) @(posedge clk);
    model.silent_home(x, 0);
    settle();
    found = 1'b0;
    foreach (obs_err[i]) if (obs_err[i].etype == ERR_TRK_TIMEOUT) found = 1'b1;
    if (!found) fail("the silent home's read was not logged as a tracker timeout");
    obs_err.delete();

    // Next read, then the late snoop and completion of the first one
    put(make_op(COP_LOOKUP, x, node_of(0), HOME, txn + 2, second));
    settle();
    home_snoop(OP_SNP_SHARED, x, node_of(0), txn + 1);
    settle();
    answer(OP_RSP_S, b, x, node_of(0), txn + 1);
    completed(0, x, txn + 1);
    settle();

    // Own snoop of the next read, and an I/O snoop behind it
    home_snoop(second == OP_RD_OWN ? OP_SNP_INV : OP_SNP_SHARED, x, node_of(0), txn + 2);
    settle();
    home_snoop(OP_SNP_INV, x, 99, txn + 3);
    settle();
    answer(second == OP_RD_OWN ? OP_RSP_I : OP_RSP_S, b, x, node_of(0), txn + 2);
    completed(0, x, txn + 2);
    settle();
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (model.present(x) && model.sharers[x][a]) answer(OP_RSP_I, a, x, 99, txn + 3);
    end
    settle();
    expect_no_errors();
  endtask

  // One node is a configured caching agent that also writes a line with
  // WR_POSTED, under the txn_id of its open read of that line. The home
  // takes the write first, so its snoop names the agent with the read's
  // txn_id and joins the read's entry. The read's own snoop must still be
  // answered, because the home completes the read only once every agent is
  // covered and the entry closes only on that completion.
  task automatic test_posted_txn(longint x, int txn);
    int answered = 0;
    read_line(0, x, txn);
    settle();
    home_snoop(OP_SNP_INV, x, node_of(0), txn);
    settle();

    // Own snoop of the read
    home_snoop(OP_SNP_SHARED, x, node_of(0), txn);
    wait_idle();
    foreach (obs_gen[i]) begin
      hdr_t h = obs_gen[i].hdr;
      if (h.opcode == OP_RSP_FLT && h.txn_id == txn && h.dst_id == HOME) answered++;
    end
    foreach (obs_mc[i]) begin
      if (obs_mc[i].hdr.opcode == OP_SNP_SHARED && obs_mc[i].hdr.txn_id == txn) answered++;
    end
    if (answered == 0) fail("the read's own snoop got no RSP_FLT and no copy before its Complete");
    compare();

    // Complete, as the home would send it, to leave the core clean
    completed(0, x, txn);
    settle();
    expect_no_errors();
  endtask

  // Timeout answers against the bound. Each entry must give up its answers
  // no sooner than its TRK_TIMEOUT ticks and be free again within
  // TRK_TIMEOUT + 2 ticks of opening. The answer to an entry leaves in the
  // cycle after the entry closes, and its operation is taken a few cycles
  // before the entry opens, so the bound is checked from the take to the
  // answer. Snoops have txn_id 500 and up, reads 1000 and up.
  task automatic check_timeout_bound(longint taken[int], int ticks[int], int snoops, int reads,
                                     string what);
    longint answered[int];
    longint worst = 0;
    longint earliest = 1 << 30;
    int     data_errs = 0;
    int     rsp_errs = 0;
    int     timeouts = 0;
    foreach (obs_gen[k]) begin
      hdr_t h = obs_gen[k].hdr;
      int   txn = int'(h.txn_id);
      if (h.status != ST_TIMEOUT) continue;
      if (h.opcode == OP_DATA_ERR && txn >= 1000 && txn < 1000 + reads &&
          h.dst_id == node_of((txn - 1000) % NUM_AGENTS)) begin
        data_errs++;
      end else if (h.opcode == OP_RSP_ERR && txn >= 500 && txn < 500 + snoops &&
                   h.dst_id == HOME && h.agent_mask == MAX_AGENTS'(model.configured())) begin
        rsp_errs++;
      end else begin
        fail($sformatf("%s: unexpected timeout answer %s", what, op_str(h)));
        continue;
      end
      if (answered.exists(txn)) fail($sformatf("%s: second answer for txn %0d", what, txn));
      answered[txn] = gen_at[k];
    end
    foreach (taken[txn]) begin
      if (!answered.exists(txn)) fail($sformatf("%s: txn %0d never answered", what, txn));
    end
    foreach (answered[txn]) begin
      longint took = answered[txn] - taken[txn];
      longint late = took - TICK_CYCLES * ticks[txn];
      if (late > worst) worst = late;
      if (late < earliest) earliest = late;
      if (took > TICK_CYCLES * (ticks[txn] + 2)) begin
        fail($sformatf("%s: txn %0d answered %0d cycles after it was taken, bound %0d", what,
                       txn, took, TICK_CYCLES * (ticks[txn] + 2)));
      end
      if (took < TICK_CYCLES * ticks[txn]) begin
        fail($sformatf("%s: txn %0d expired %0d cycles after it was taken, before %0d", what,
                       txn, took, TICK_CYCLES * ticks[txn]));
      end
    end
    foreach (obs_err[i]) if (obs_err[i].etype == ERR_TRK_TIMEOUT) timeouts++;
    $display("%s: %0d DATA_ERR, %0d RSP_ERR, %0d logged, answered %0d to %0d cycles after the timeout, bound %0d",
             what, data_errs, rsp_errs, timeouts, earliest, worst, 2 * TICK_CYCLES);
    if (data_errs != reads || rsp_errs != snoops) begin
      fail($sformatf("%s: %0d DATA_ERR and %0d RSP_ERR, expected %0d and %0d", what, data_errs,
                     rsp_errs, reads, snoops));
    end
    if (timeouts != snoops + reads) fail($sformatf("%s: %0d tracker timeouts logged", what, timeouts));
    obs_rel.delete();
    obs_gen.delete();
    obs_mc.delete();
    obs_err.delete();
    gen_at.delete();
  endtask

  // One operation that opens an entry with the given timeout, offered so
  // that the core takes it in cycle 'at'. The core samples the timeout when
  // the entry opens, three cycles after the take.
  task automatic open_timed(coh_op_t op, int ticks, longint at, ref longint taken[int],
                            ref int ticks_of[int]);
    int txn = int'(op.hdr.txn_id);
    // Pushed at a falling edge, an operation is offered after the next
    // rising edge and taken at the one after
    while (cyc < at - 2) @(negedge clk);
    trk_timeout = 16'(ticks);
    ticks_of[txn] = ticks;
    if (op.kind == COP_SNOOP) begin
      snp_q.push_back(op);
      while (snp_q.size() != 0) @(negedge clk);
      taken[txn] = snp_accept_at[snp_accept_at.size()-1];
    end else begin
      lkp_q.push_back(op);
      while (lkp_q.size() != 0) @(negedge clk);
      taken[txn] = lkp_accept_at[lkp_accept_at.size()-1];
    end
    if (taken[txn] != at) fail($sformatf("txn %0d taken in cycle %0d, not %0d", txn, taken[txn], at));
  endtask

  // Every tracker entry open at once and none answered: snoops in broadcast
  // mode whose copies are never answered, and reads whose home stays
  // silent. First all 192 are opened back to back, so they fall due one per
  // cycle in the order of their entries. Then half of them are opened one
  // every other cycle, and the other half in the same way with a timeout 12
  // ticks shorter and an odd offset, so that entries of the two halves fall
  // due in turn and far from the order of their entries.
  task automatic test_timeout_bound();
    localparam int SNOOPS = TRK_KEPT;
    localparam int READS = TRK_ENTRIES - TRK_KEPT;
    localparam int INTERLEAVE_GAP = 7;
    longint start;
    longint taken[int];
    int     ticks_of[int];
    coh_op_t ops[$];

    sf_bcast = 1'b1;
    for (int i = 0; i < SNOOPS; i++) begin
      ops.push_back(make_op(COP_SNOOP, line_of(i, 7), HOME, NODE_BCAST, 500 + i, OP_SNP_INV, 99));
    end
    for (int i = 0; i < READS; i++) begin
      ops.push_back(make_op(COP_LOOKUP, line_of(SNOOPS + i, 7), node_of(i % NUM_AGENTS), HOME,
                            1000 + i));
    end

    // Back to back
    #1 trk_timeout = 16'd16;
    snp_accept_at.delete();
    lkp_accept_at.delete();
    foreach (ops[i]) begin
      if (ops[i].kind == COP_SNOOP) snp_q.push_back(ops[i]);
      else lkp_q.push_back(ops[i]);
      ticks_of[int'(ops[i].hdr.txn_id)] = 16;
    end
    while ((lkp_q.size() != 0 || snp_q.size() != 0) && cyc < 100000) @(posedge clk);
    if (snp_accept_at[SNOOPS-1] - snp_accept_at[0] >= SNOOPS ||
        lkp_accept_at[READS-1] - snp_accept_at[0] >= TRK_ENTRIES + 4) begin
      fail("entries not opened back to back");
    end
    foreach (snp_accept_at[i]) taken[500 + i] = snp_accept_at[i];
    foreach (lkp_accept_at[i]) taken[1000 + i] = lkp_accept_at[i];
    repeat (TICK_CYCLES * 20) @(posedge clk);
    check_timeout_bound(taken, ticks_of, SNOOPS, READS, "back to back");

    // In turn
    taken.delete();
    @(negedge clk);
    start = cyc + 4;
    for (int i = 0; i < TRK_ENTRIES / 2; i++) begin
      open_timed(ops[i], 30, start + 2 * i, taken, ticks_of);
    end
    start += TRK_ENTRIES + INTERLEAVE_GAP;
    for (int i = 0; i < TRK_ENTRIES / 2; i++) begin
      open_timed(ops[TRK_ENTRIES / 2 + i], 18, start + 2 * i, taken, ticks_of);
    end
    repeat (4) @(posedge clk);
    #1 trk_timeout = 16'd0;
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      int txn = int'(ops[i].hdr.txn_id);
      if ((taken[txn] + TICK_CYCLES * ticks_of[txn]) % 2 != (start + 1 + i / (TRK_ENTRIES / 2)) % 2) begin
        fail($sformatf("in turn: txn %0d does not fall due in its turn", txn));
      end
    end
    repeat (TICK_CYCLES * 34) @(posedge clk);
    check_timeout_bound(taken, ticks_of, SNOOPS, READS, "in turn");
  endtask

  // Random transactions, one step at a time, on more lines of one set than
  // it has ways: reads, own and I/O snoops with their answers, evictions
  // and back-invalidations. At most one Lookup is parked at a time, so the
  // order of retries is never open.
  task automatic test_random(int steps);
    localparam int HOLD = 2;
    localparam int OPEN = 1;
    localparam int PARKED = 3;
    longint lines[$];
    int     agents = (NUM_AGENTS < 6) ? NUM_AGENTS : 6;
    int     st[longint][MAX_AGENTS];
    int     reader[longint];
    int     read_txn[longint];
    int     parked_agent = -1;
    longint parked_line;
    int     txn = 1000;
    int     done_reads = 0;
    int     done_bi = 0;

    for (int t = 0; t < 20; t++) lines.push_back(line_of(70, 200 + t));
    for (int t = 0; t < 4; t++) lines.push_back(line_of(71, 200 + t));
    foreach (lines[i]) begin
      reader[lines[i]] = -1;
      for (int a = 0; a < MAX_AGENTS; a++) st[lines[i]][a] = 0;
    end

    for (int step = 0; step < steps && errors == 0; step++) begin
      longint x = lines[$urandom_range(0, lines.size() - 1)];
      int     action = $urandom_range(0, 3);
      int     a = $urandom_range(0, agents - 1);
      txn++;

      // The parked read is released once a close wakes it
      if (parked_agent >= 0 && model.find(ENT_REQ, parked_line, parked_agent) != null) begin
        st[parked_line][parked_agent] = OPEN;
        reader[parked_line] = parked_agent;
        parked_agent = -1;
      end

      case (action)
        0: begin
          bit busy = reader[x] >= 0 || parked_agent >= 0;
          if (busy || st[x][a] != 0) continue;
          read_txn[x] = txn;
          read_line(a, x, txn);
          settle();
          while (bi_seen.size() != 0) begin
            foreach (bi_seen[i]) begin
              for (int b = 0; b < NUM_AGENTS; b++) begin
                if (bi_seen[i].targets[b] && st[bi_seen[i].hdr.addr][b] == HOLD) begin
                  st[bi_seen[i].hdr.addr][b] = 0;
                end
              end
            end
            done_bi++;
            answer_bi();
            settle();
          end
          if (model.find(ENT_REQ, x, a) != null) begin
            st[x][a] = OPEN;
            reader[x] = a;
          end else begin
            st[x][a] = PARKED;
            parked_agent = a;
            parked_line = x;
          end
        end
        1: begin
          int                  r = reader[x];
          bit                  inv = $urandom_range(0, 1);
          bit [MAX_AGENTS-1:0] targets;
          if (r < 0) continue;
          targets = model.sharers[x];
          targets[r] = 1'b0;
          home_snoop(inv ? OP_SNP_INV : OP_SNP_SHARED, x, node_of(r), read_txn[x]);
          settle();
          for (int b = 0; b < NUM_AGENTS; b++) begin
            if (!targets[b]) continue;
            answer((st[x][b] == HOLD && !inv) ? OP_RSP_S : OP_RSP_I, b, x, node_of(r), read_txn[x]);
            if (inv && st[x][b] == HOLD) st[x][b] = 0;
          end
          settle();
          completed(r, x, read_txn[x]);
          settle();
          st[x][r] = HOLD;
          reader[x] = -1;
          done_reads++;
        end
        2: begin
          bit                  inv = $urandom_range(0, 1);
          bit [MAX_AGENTS-1:0] targets;
          if (reader[x] >= 0 || (parked_agent >= 0 && parked_line == x)) continue;
          targets = model.present(x) ? model.sharers[x] : '0;
          home_snoop(inv ? OP_SNP_INV : OP_SNP_CUR, x, 99, txn);
          settle();
          for (int b = 0; b < NUM_AGENTS; b++) begin
            if (!targets[b]) continue;
            answer((st[x][b] == HOLD && !inv) ? OP_RSP_S : OP_RSP_I, b, x, 99, txn);
            if (inv && st[x][b] == HOLD) st[x][b] = 0;
          end
          settle();
        end
        default: begin
          if (st[x][a] != HOLD) continue;
          evicted(a, x, txn);
          settle();
          st[x][a] = 0;
        end
      endcase
    end
    $display("random: %0d reads completed, %0d back-invalidations", done_reads, done_bi);
    if (done_reads == 0 || done_bi == 0) fail("random run made no read or no back-invalidation");
    expect_no_errors();
  endtask

  // Operations back to back on one set, and on neighbouring sets, as the
  // pipeline counterexamples of the protocol models have them
  task automatic test_pipe();
    for (int gap = 0; gap < 6; gap++) begin
      longint l0 = line_of(40 + 2 * gap, 1);
      longint l1 = line_of(40 + 2 * gap, 2);
      longint l2 = line_of(41 + 2 * gap, 1);
      full_read(1, l1, 10 * gap + 1);
      // Evict done of one line and a Lookup of another in the same set
      evicted(1, l1, 10 * gap + 2);
      repeat (gap) begin
        @(posedge clk);
      end
      read_line(0, l0, 10 * gap + 3);
      settle();
      home_snoop(OP_SNP_SHARED, l0, node_of(0), 10 * gap + 3);
      settle();
      completed(0, l0, 10 * gap + 3);
      settle();
      home_snoop(OP_SNP_INV, l1, 99, 10 * gap + 5);
      settle();
      // Lookups of two sets one cycle apart take their own entries
      read_line(2 % NUM_AGENTS, l2, 10 * gap + 6);
      read_line(2 % NUM_AGENTS, line_of(60 + gap, 1), 10 * gap + 7);
      settle();
      home_snoop(OP_SNP_SHARED, l2, node_of(2 % NUM_AGENTS), 10 * gap + 6);
      home_snoop(OP_SNP_SHARED, line_of(60 + gap, 1), node_of(2 % NUM_AGENTS), 10 * gap + 7);
      settle();
      completed(2 % NUM_AGENTS, l2, 10 * gap + 6);
      completed(2 % NUM_AGENTS, line_of(60 + gap, 1), 10 * gap + 7);
      settle();
    end
    expect_no_errors();
  endtask

  // More parked Lookups than the pending table holds: the queue stops
  // taking them, snoops still get their kept entries, and none is lost
  task automatic test_pending_full();
    longint  x = line_of(30, 1);
    longint  y = line_of(31, 1);
    coh_op_t flood[$];
    coh_op_t counts[$];
    int      released = 0;
    int      guard = 0;
    read_line(0, x, 1);
    settle();
    for (int i = 0; i < 70; i++) begin
      coh_op_t op = make_op(COP_LOOKUP, x, node_of(1 + i % (NUM_AGENTS - 1)), HOME, 200 + i);
      op.port = i % 16;
      op.slot = 10 + i / 16;
      flood.push_back(op);
      put(op, 1'b0);
    end
    repeat (400) @(posedge clk);
    if (lkp_q.size() != 70 - (PEND_ENTRIES - PEND_KEPT)) begin
      fail($sformatf("%0d Lookups taken into a full pending table, expected %0d", 70 - lkp_q.size(),
                     PEND_ENTRIES - PEND_KEPT));
    end
    if (obs_rel.size() != 0) fail("a Lookup parked behind an open read was released");
    home_snoop(OP_SNP_INV, y, 99, 5);
    wait_idle();
    if (obs_gen.size() != 1) fail("snoop not answered while the Lookups fill the pending table");
    obs_gen.delete();

    // Close each read in turn; every flooded Lookup is released once
    home_snoop(OP_SNP_SHARED, x, node_of(0), 1, 1'b0);
    wait_idle();
    completed(0, x, 1);
    while (released < 70 && guard < 200) begin
      slice_rel_t rels[$];
      guard++;
      wait_idle();
      foreach (obs_rel[i]) rels.push_back(obs_rel[i]);
      obs_rel.delete();
      obs_mc.delete();
      obs_gen.delete();
      foreach (rels[r]) begin
        int agent = -1;
        int txn = 0;
        bit verdict = 1'b0;
        // Verdicts on the answers counted below
        foreach (counts[i]) begin
          if (counts[i].port == rels[r].port && counts[i].slot == rels[r].slot &&
              counts[i].gen == rels[r].gen) begin
            if (rels[r].drop) fail("an answer of an open entry was dropped");
            counts.delete(i);
            verdict = 1'b1;
            break;
          end
        end
        if (verdict) continue;
        foreach (flood[i]) begin
          if (flood[i].port == rels[r].port && flood[i].slot == rels[r].slot) begin
            agent = int'(flood[i].hdr.src_id) - NODE_BASE;
            txn = int'(flood[i].hdr.txn_id);
            flood.delete(i);
            break;
          end
        end
        if (agent < 0) begin
          fail($sformatf("release of port %0d slot %0d, which is no waiting Lookup", rels[r].port,
                         rels[r].slot));
          continue;
        end
        released++;
        put(make_op(COP_SNOOP, x, HOME, NODE_BCAST, txn, OP_SNP_SHARED, node_of(agent)),
            1'b0);
        wait_idle();
        foreach (obs_mc[m]) begin
          for (int a = 0; a < NUM_AGENTS; a++) begin
            if (obs_mc[m].targets[a]) begin
              coh_op_t count = make_op(COP_COUNT, x, node_of(a), HOME, txn, OP_RSP_S,
                                       node_of(agent));
              count.hdr.agent_mask = obs_mc[m].hdr.agent_mask;
              count.hdr.mcast = 1'b1;
              count.port = 20 + a % 12;
              count.slot = released % 64;
              counts.push_back(count);
              put(count, 1'b0);
            end
          end
        end
        obs_mc.delete();
        put(make_op(COP_COMPLETE, x, HOME, node_of(agent), txn, OP_CMP_DATA), 1'b0);
      end
    end
    if (released != 70) fail($sformatf("%0d of 70 parked Lookups released", released));
    obs_gen.delete();
    expect_no_errors();
  endtask

  // One Lookup per cycle on a conflict-free stream
  task automatic test_rate();
    int     count = 120;
    longint first;
    longint last;
    real    rate;
    for (int i = 0; i < count; i++) begin
      coh_op_t op = make_op(COP_LOOKUP, line_of(100 + i, 1), node_of(i % NUM_AGENTS), HOME, i);
      op.port = i % 16;
      op.slot = i % 64;
      lkp_q.push_back(op);
    end
    lkp_accept_at.delete();
    rel_at.delete();
    while (lkp_q.size() != 0 && cyc < 100000) @(posedge clk);
    repeat (SETTLE) @(posedge clk);
    first = lkp_accept_at[0];
    last = lkp_accept_at[lkp_accept_at.size()-1];
    rate = real'(lkp_accept_at.size() - 1) / real'(last - first);
    $display("PERF slice Lookups accepted %0d in %0d cycles, %0.3f per cycle, target 1",
             lkp_accept_at.size(), last - first + 1, rate);
    if (last - first + 1 > count) fail($sformatf("%0d Lookups took %0d cycles", count, last - first + 1));
    if (obs_rel.size() != count) fail($sformatf("%0d releases for %0d Lookups", obs_rel.size(), count));
    if (rel_at.size() == count && rel_at[count-1] - rel_at[0] + 1 > count) begin
      fail($sformatf("releases spread over %0d cycles", rel_at[count-1] - rel_at[0] + 1));
    end
    obs_rel.delete();
  endtask

  // Whole caching reads of a conflict-free line stream: each Lookup's own
  // snoop comes 16 to 32 cycles after the Lookup is taken, and its Complete
  // as long after the snoop, so the three kinds meet in no fixed pattern.
  // While Lookups still wait, every cycle must start an operation.
  localparam int FLOW_GAP = 16;

  task automatic test_flow_rate();
    int     count = 120;
    int     snp_sent = 0;
    int     cmp_sent = 0;
    int     started = 0;
    longint snp_due = -1;
    longint cmp_due = -1;
    longint first;
    longint last;
    real    rate;
    for (int i = 0; i < count; i++) begin
      coh_op_t op = make_op(COP_LOOKUP, line_of(300 + i, 1), node_of(i % NUM_AGENTS), HOME, i);
      op.port = 5'(i % 16);
      op.slot = 6'(i % 64);
      put(op);
    end
    lkp_accept_at.delete();
    snp_accept_at.delete();
    upd_accept_at.delete();
    while (cmp_sent < count && cyc < 100000) begin
      @(posedge clk);
      #2;
      if (snp_due < 0 && snp_sent < lkp_accept_at.size()) begin
        snp_due = lkp_accept_at[snp_sent] + FLOW_GAP + $urandom_range(0, FLOW_GAP);
      end
      if (snp_due >= 0 && cyc >= snp_due) begin
        home_snoop(OP_SNP_SHARED, line_of(300 + snp_sent, 1), node_of(snp_sent % NUM_AGENTS),
                   snp_sent);
        snp_sent++;
        snp_due = -1;
      end
      if (cmp_due < 0 && cmp_sent < snp_accept_at.size()) begin
        cmp_due = snp_accept_at[cmp_sent] + FLOW_GAP + $urandom_range(0, FLOW_GAP);
      end
      if (cmp_due >= 0 && cyc >= cmp_due) begin
        completed(cmp_sent % NUM_AGENTS, line_of(300 + cmp_sent, 1), cmp_sent);
        cmp_sent++;
        cmp_due = -1;
      end
    end
    settle();
    first = lkp_accept_at[0];
    last = lkp_accept_at[lkp_accept_at.size()-1];
    foreach (lkp_accept_at[i]) started++;
    foreach (snp_accept_at[i]) if (snp_accept_at[i] <= last) started++;
    foreach (upd_accept_at[i]) if (upd_accept_at[i] <= last) started++;
    rate = real'(started) / real'(last - first + 1);
    $display("PERF slice whole-read operations started %0d in %0d cycles, %0.3f per cycle, target 1",
             started, last - first + 1, rate);
    if (started != last - first + 1) begin
      fail($sformatf("%0d operations started in %0d cycles while Lookups waited", started,
                     last - first + 1));
    end
    if (snp_accept_at.size() != count || upd_accept_at.size() != count) begin
      fail($sformatf("%0d snoops and %0d Completes taken for %0d reads", snp_accept_at.size(),
                     upd_accept_at.size(), count));
    end
  endtask

  // Stored bit errors, flipped in the RAM models of a sub-bank until the row
  // is written again
  string tb_path;

  initial tb_path = $sformatf("%m");

  task automatic flip_row(int sub, int row, logic [2047:0] mask);
    string ram;
    ram = $sformatf("%s.u_dut.u_bank.g_sub[%0d].u_ram", tb_path, sub);
    if (csw_ram_model_pkg::flip(ram, row, mask) == 0) begin
      fail($sformatf("no RAM model took a flip of row %0d in %s", row, ram));
    end
  endtask

  // Row bits of one set flipped: per way, 'flips' bits of its code word
  task automatic inject_row(int set, int flips);
    logic [SF_WAYS*sf_way_bits()-1:0] mask = '0;
    for (int w = 0; w < SF_WAYS; w++) begin
      for (int f = 0; f < flips; f++) mask[w*sf_way_bits()+3+7*f] = 1'b1;
    end
    flip_row(set & 1, set >> 1, 2048'(mask));
  endtask

  function automatic int sf_way_bits();
    // Way data is valid, tag, sharers and rank; SECDED adds the parity bits
    int data = 1 + (40 - 2 - $clog2(SETS)) + NUM_AGENTS + SF_RANK_W;
    int parity = 0;
    while ((1 << parity) < data + parity + 1) parity++;
    return data + parity + 1;
  endfunction

  task automatic configure();
    agent_cfg = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agent_cfg[a].valid = 1'b1;
      agent_cfg[a].node = node_of(a);
      agent_cfg[a].port = a % 16;
      model.table_cfg[a] = agent_cfg[a];
    end
  endtask

  initial begin
    string name;
    if (!$value$plusargs("test=%s", test_name)) test_name = "sf16_lookup";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    void'($urandom(seed));
    model = new(SETS, NUM_AGENTS, 512 / FLIT_W);
    rst_n = 1'b0;
    upd_op = '0;
    snp_op = '0;
    lkp_op = '0;
    sf_bcast = 1'b0;
    sf_init = 1'b0;
    trk_timeout = 16'd0;
    rel_ready = 1'b1;
    gen_ready = 1'b1;
    mc_stalled = '0;
    configure();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    name = test_name;
    for (int i = 0; i < test_name.len(); i++) begin
      if (test_name[i] == "_") begin
        name = test_name.substr(i + 1, test_name.len() - 1);
        break;
      end
    end
    if (name != "sweep") wait_init_done(4 * SETS + 100);
    case (name)
      "sweep":   test_sweep();
      "sweep_buffered": test_sweep_buffered();
      "sweep_timeout": test_sweep_timeout();
      "lookup":  test_lookup();
      "capacity": test_capacity();
      "pending": test_pending();
      "count":   test_count();
      "evict":   test_evict();
      "bcast":   test_bcast();
      "ecc":     test_ecc();
      "timeout": test_timeout();
      "late_snoop": begin
        test_late_snoop(OP_RD_OWN, line_of(28, 9), 10);
        test_late_snoop(OP_RD_SHARED, line_of(29, 9), 20);
      end
      "posted_txn": test_posted_txn(line_of(30, 9), 40);
      "timeout_bound": test_timeout_bound();
      "rate":    test_rate();
      "flow_rate": test_flow_rate();
      "pending_full": test_pending_full();
      "pipe":    test_pipe();
      "random":  test_random(2000);
      "backpressure": begin
        rel_backpressure = 60;
        gen_backpressure = 60;
        test_pending();
        test_count();
      end
      default:   fail($sformatf("no test named %s", name));
    endcase
    repeat (10) @(posedge clk);
    $display("%s: %0d cycles, %0d releases, %0d responses and %0d multicast loads checked",
             test_name, cyc, checked_rel, checked_gen, checked_mc);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  end
endmodule
