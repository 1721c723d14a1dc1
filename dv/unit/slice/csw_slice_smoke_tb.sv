// Directed smoke test of the slice core, expectations from the coherence
// specification's operation rules
`timescale 1ns / 1ps

module csw_slice_smoke_tb;
  import csw_pkg::*;

  localparam int unsigned SF_ENTRIES = 16384;
  localparam int unsigned NUM_AGENTS = 4;
  localparam int unsigned SET_W = 8;
  localparam logic [NODE_W-1:0] HOME = 6'd40;
  localparam logic [NODE_W-1:0] IO = 6'd41;

  logic clk = 1'b0;
  logic rst_n;
  always #1 clk = !clk;

  coh_op_t upd_op, snp_op, lkp_op;
  logic upd_ready, snp_ready, lkp_ready;
  agent_cfg_t [MAX_AGENTS-1:0] agent_cfg;
  logic bcast;
  logic init;
  logic init_done, uncorr, bi_timeout;
  logic [15:0] timeout;
  err_evt_t err_evt;
  logic rel_ready = 1'b1;
  slice_rel_t rel;
  mc_load_t mc_load;
  mc_cancel_t mc_cancel;
  gen_msg_t gen;

  csw_slice_core #(
      .SLICE     (0),
      .FLIT_W    (256),
      .SF_ENTRIES(SF_ENTRIES),
      .NUM_AGENTS(NUM_AGENTS)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .upd_op_i       (upd_op),
      .upd_ready_o    (upd_ready),
      .snp_op_i       (snp_op),
      .snp_ready_o    (snp_ready),
      .lkp_op_i       (lkp_op),
      .lkp_ready_o    (lkp_ready),
      .agent_cfg_i    (agent_cfg),
      .sf_bcast_i     (bcast),
      .sf_init_i      (init),
      .sf_init_done_o (init_done),
      .sf_uncorr_o    (uncorr),
      .sf_bi_timeout_o(bi_timeout),
      .trk_timeout_i  (timeout),
      .err_evt_o      (err_evt),
      .rel_o          (rel),
      .rel_ready_i    (rel_ready),
      .mc_load_o      (mc_load),
      .mc_cancel_o    (mc_cancel),
      .gen_o          (gen),
      .gen_ready_i    (1'b1)
  );

  // Observations
  int cycle = 0;
  int errors = 0;
  slice_rel_t rels[$];
  gen_msg_t gens[$];
  mc_load_t loads[$];
  err_evt_t evts[$];
  int rel_cycles[$];
  int cancels = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    // Outputs are watched only out of reset
    if (rst_n && rel.valid && rel_ready) begin
      rels.push_back(rel);
      rel_cycles.push_back(cycle);
    end
    if (rst_n && gen.valid) gens.push_back(gen);
    if (rst_n && mc_load.valid) loads.push_back(mc_load);
    if (rst_n && mc_cancel.valid) cancels++;
    if (rst_n && err_evt.valid) evts.push_back(err_evt);
  end

  function automatic logic [ADDR_W-1:0] line_addr(int unsigned tag, int unsigned set);
    return {ADDR_W'(tag) << (SET_W + SLICE_W)} | (ADDR_W'(set) << SLICE_W);
  endfunction

  function automatic logic [NODE_W-1:0] node(int unsigned agent);
    return NODE_W'(10 + agent);
  endfunction

  function automatic coh_op_t op(cop_e kind, opcode_e opcode, logic [ADDR_W-1:0] addr,
                                 logic [NODE_W-1:0] src, logic [NODE_W-1:0] dst,
                                 logic [TXN_W-1:0] txn, logic [NODE_W-1:0] orig,
                                 int unsigned slot);
    coh_op_t o;
    o = '0;
    o.valid = 1'b1;
    o.kind = kind;
    o.port = PORT_W'(slot % 8);
    o.slot = IBUF_PTR_W'(slot);
    o.hdr.opcode = opcode;
    o.hdr.addr = addr;
    o.hdr.src_id = src;
    o.hdr.dst_id = dst;
    o.hdr.txn_id = txn;
    o.hdr.orig_id = orig;
    return o;
  endfunction

  // The testbench drives a little after each rising edge and samples ready
  // at the falling edge
  task automatic step(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #0.1;
  endtask

  task automatic send(coh_op_t o);
    if ($test$plusargs("trace")) $display("%0d send %s %h", cycle, o.kind.name(), o.hdr.addr);
    if (o.kind == COP_LOOKUP) lkp_op = o;
    else if (o.kind == COP_SNOOP) snp_op = o;
    else upd_op = o;
    forever begin
      @(negedge clk);
      if ((o.kind == COP_LOOKUP && lkp_ready) || (o.kind == COP_SNOOP && snp_ready) ||
          (o.kind != COP_LOOKUP && o.kind != COP_SNOOP && upd_ready)) break;
    end
    step(1);
    if (o.kind == COP_LOOKUP) lkp_op = '0;
    else if (o.kind == COP_SNOOP) snp_op = '0;
    else upd_op = '0;
  endtask

  task automatic lookup(int unsigned agent, logic [ADDR_W-1:0] addr, int unsigned slot);
    send(op(COP_LOOKUP, OP_RD_SHARED, addr, node(agent), HOME, TXN_W'(slot), '0, slot));
  endtask

  task automatic snoop(opcode_e opcode, logic [ADDR_W-1:0] addr, logic [NODE_W-1:0] orig,
                       int unsigned txn);
    send(op(COP_SNOOP, opcode, addr, HOME, NODE_BCAST, TXN_W'(txn), orig, 0));
  endtask

  // Answers carry the tag of the copy they answer in agent_mask
  task automatic count(int unsigned agent, opcode_e opcode, logic [ADDR_W-1:0] addr,
                       logic [NODE_W-1:0] orig, int unsigned txn, logic [MAX_AGENTS-1:0] tag);
    coh_op_t o;
    o = op(COP_COUNT, opcode, addr, node(agent), HOME, TXN_W'(txn), orig, 50);
    o.hdr.agent_mask = tag;
    o.hdr.mcast = 1'b1;
    send(o);
  endtask

  task automatic complete(int unsigned agent, logic [ADDR_W-1:0] addr, int unsigned txn);
    send(op(COP_COMPLETE, OP_CMP_DATA, addr, HOME, node(agent), TXN_W'(txn), '0, 0));
  endtask

  task automatic evict_done(int unsigned agent, logic [ADDR_W-1:0] addr, int unsigned slot);
    send(op(COP_EVICT_DONE, OP_CMP, addr, HOME, node(agent), '0, '0, slot));
  endtask

  task automatic bi_rsp(int unsigned agent, logic [ADDR_W-1:0] addr, logic [TXN_W-1:0] txn,
                        logic [MAX_AGENTS-1:0] tag);
    coh_op_t o;
    o = op(COP_BI_RSP, OP_BI_RSP, addr, node(agent), NODE_SWITCH, txn, '0, 0);
    o.hdr.agent_mask = tag;
    send(o);
  endtask

  task automatic settle();
    step(12);
  endtask

  // Stored bit errors, flipped in the RAM models of a sub-bank until the row
  // is written again
  string tb_path;

  initial tb_path = $sformatf("%m");

  task automatic flip_row(int sub, int row, logic [2047:0] mask);
    string ram;
    ram = $sformatf("%s.dut.u_bank.g_sub[%0d].u_ram", tb_path, sub);
    if (csw_ram_model_pkg::flip(ram, row, mask) == 0) begin
      check(1'b0, $sformatf("no RAM model took a flip of row %0d in %s", row, ram));
    end
  endtask

  task automatic check(bit cond, string what);
    if (!cond) begin
      errors++;
      $display("ERROR cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic expect_rel(int unsigned slot, string what);
    check(rels.size() == 1 && rels[0].slot == IBUF_PTR_W'(slot) && !rels[0].drop,
          $sformatf("%s: release of slot %0d, saw %0d releases", what, slot, rels.size()));
    rels.delete();
    rel_cycles.delete();
  endtask

  // Verdicts on held answers: forward (drop low) or drop
  task automatic expect_verdicts(int unsigned forwarded, int unsigned dropped, string what);
    int f;
    int d;
    f = 0;
    d = 0;
    foreach (rels[i]) begin
      if (rels[i].drop) d++;
      else f++;
    end
    check(f == forwarded && d == dropped && rels.size() == forwarded + dropped,
          $sformatf("%s: %0d forwarded and %0d dropped, saw %0d and %0d", what, forwarded,
                    dropped, f, d));
    rels.delete();
    rel_cycles.delete();
  endtask

  task automatic expect_flt(logic [MAX_AGENTS-1:0] mask, string what);
    check(gens.size() == 1 && gens[0].hdr.opcode == OP_RSP_FLT && gens[0].hdr.dst_id == HOME &&
          gens[0].hdr.agent_mask == mask,
          $sformatf("%s: RSP_FLT mask %b, saw %0d messages (mask %b)", what, mask, gens.size(),
                    gens.size() ? gens[0].hdr.agent_mask : '0));
    gens.delete();
  endtask

  logic [MAX_AGENTS-1:0] tag;

  task automatic expect_load(logic [MAX_AGENTS-1:0] targets, opcode_e opcode, string what);
    check(loads.size() == 1 && loads[0].targets == targets && loads[0].hdr.opcode == opcode &&
          loads[0].hdr.agent_mask[7:0] == loads[0].entry,
          $sformatf("%s: load of %b, saw %0d loads (targets %b)", what, targets, loads.size(),
                    loads.size() ? loads[0].targets : '0));
    tag = loads.size() ? loads[0].hdr.agent_mask : '0;
  endtask

  task automatic expect_quiet(string what);
    check(rels.size() == 0 && gens.size() == 0 && loads.size() == 0,
          $sformatf("%s: expected nothing, saw %0d releases %0d messages %0d loads", what,
                    rels.size(), gens.size(), loads.size()));
    rels.delete();
    gens.delete();
    loads.delete();
  endtask

  string label = "slice_smoke";
  logic [ADDR_W-1:0] x, y;
  logic [TXN_W-1:0] bi_txn;
  int first_cycle;

  initial begin
    rst_n = 1'b0;
    void'($value$plusargs("test=%s", label));
    upd_op = '0;
    snp_op = '0;
    lkp_op = '0;
    agent_cfg = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agent_cfg[a].valid = 1'b1;
      agent_cfg[a].node = node(a);
      agent_cfg[a].port = PORT_W'(a + 1);
    end
    bcast = 1'b0;
    init = 1'b0;
    // Entries load their timer when they open. Until the timeout sections
    // it is long enough that nothing expires.
    timeout = 16'd100;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait (init_done);
    step(1);

    // Read with no sharers: released, own snoop joins, filtered for all
    x = line_addr(5, 3);
    lookup(0, x, 1);
    settle();
    expect_rel(1, "first read");
    snoop(OP_SNP_SHARED, x, node(0), 1);
    settle();
    expect_flt(4'b1111, "own snoop, no sharer");
    check(loads.size() == 0, "own snoop, no sharer: no load");
    complete(0, x, 1);
    settle();
    expect_quiet("complete closes");

    // Second reader: one copy to agent 0, its RSP_I clears the bit
    lookup(1, x, 2);
    settle();
    expect_rel(2, "second read");
    snoop(OP_SNP_INV, x, node(1), 2);
    settle();
    expect_flt(4'b1110, "snoop of agent 1's read");
    expect_load(4'b0001, OP_SNP_INV, "snoop of agent 1's read");
    loads.delete();
    count(0, OP_RSP_I, x, node(1), 2, tag);
    complete(1, x, 2);
    settle();
    expect_verdicts(1, 0, "count");
    expect_quiet("count and complete");
    count(0, OP_RSP_I, x, node(1), 2, tag);
    settle();
    expect_verdicts(0, 1, "late count of a closed entry");

    // An I/O snoop now reaches agent 1 only, and opens a SNP entry
    snoop(OP_SNP_CUR, x, IO, 102);
    settle();
    expect_flt(4'b1101, "I/O snoop");
    expect_load(4'b0010, OP_SNP_CUR, "I/O snoop");
    loads.delete();
    count(1, OP_RSP_S, x, IO, 102, tag);
    settle();
    expect_verdicts(1, 0, "I/O snoop count");
    expect_quiet("I/O snoop count");

    // A Lookup blocked by a REQ entry parks and retries after Complete
    lookup(2, x, 3);
    settle();
    expect_rel(3, "third read");
    lookup(3, x, 4);
    settle();
    expect_quiet("fourth read parks");
    snoop(OP_SNP_SHARED, x, node(2), 3);
    settle();
    expect_flt(4'b1101, "snoop of agent 2's read");
    expect_load(4'b0010, OP_SNP_SHARED, "snoop of agent 2's read");
    loads.delete();
    count(1, OP_RSP_S, x, node(2), 3, tag);
    complete(2, x, 3);
    settle();
    check(rels.size() == 2 && rels[0].slot == 50 && rels[1].slot == 4,
          "count, then the parked read retried");
    rels.delete();
    snoop(OP_SNP_SHARED, x, node(3), 4);
    settle();
    expect_flt(4'b1001, "snoop of agent 3's read");
    expect_load(4'b0110, OP_SNP_SHARED, "snoop of agent 3's read");
    loads.delete();
    count(1, OP_RSP_S, x, node(3), 4, tag);
    count(2, OP_RSP_S, x, node(3), 4, tag);
    complete(3, x, 4);
    settle();
    expect_verdicts(2, 0, "fourth read's counts");
    expect_quiet("fourth read closes");

    // Evict done clears the bit and releases
    evict_done(3, x, 9);
    settle();
    expect_rel(9, "evict done");

    // Fill set 7 with agent 2, the next miss evicts the LRU way (the first)
    for (int t = 0; t < SF_WAYS; t++) begin
      y = line_addr(100 + t, 7);
      lookup(2, y, 10 + t % 8);
      settle();
      expect_rel(10 + t % 8, "fill");
      snoop(OP_SNP_SHARED, y, node(2), 10 + t % 8);
      complete(2, y, 10 + t % 8);
      settle();
      gens.delete();
    end
    y = line_addr(200, 7);
    lookup(1, y, 30);
    settle();
    check(rels.size() == 0, "capacity miss parks");
    expect_load(4'b0100, OP_BI_SNP, "back-invalidation");
    check(loads.size() == 1 && loads[0].hdr.addr == line_addr(100, 7),
          "back-invalidation of the least recently used line");
    bi_txn = loads.size() ? loads[0].hdr.txn_id : '0;
    check(bi_txn == TXN_W'(tag[7:0]), "BI_SNP names its entry in txn_id");
    loads.delete();
    bi_rsp(2, line_addr(100, 7), bi_txn, tag ^ 32'h100);
    settle();
    expect_quiet("BI response of the wrong generation is dropped");
    bi_rsp(2, line_addr(100, 7), bi_txn, tag);
    settle();
    expect_rel(30, "capacity miss retried");

    // Broadcast mode: every configured agent except the requester
    bcast = 1'b1;
    snoop(OP_SNP_INV, line_addr(77, 9), IO, 300);
    settle();
    check(gens.size() == 0, "broadcast snoop of an I/O agent: no RSP_FLT");
    expect_load(4'b1111, OP_SNP_INV, "broadcast snoop");
    loads.delete();
    for (int a = 0; a < NUM_AGENTS; a++) count(a, OP_RSP_I, line_addr(77, 9), IO, 300, tag);
    settle();
    bcast = 1'b0;
    expect_verdicts(4, 0, "broadcast counts");
    expect_quiet("broadcast counts");

    // Conflict-free Lookup stream, one per cycle
    first_cycle = cycle;
    fork
      begin
        for (int i = 0; i < 32; i++) begin
          lkp_op = op(COP_LOOKUP, OP_RD_OWN, line_addr(300 + i, 20 + i), node(i % 4), HOME,
                      TXN_W'(i), '0, i);
          do @(negedge clk); while (!lkp_ready);
          step(1);
        end
        lkp_op = '0;
      end
    join
    settle();
    check(rels.size() == 32, $sformatf("stream: %0d releases", rels.size()));
    check(rel_cycles.size() == 32 && rel_cycles[31] - rel_cycles[0] == 31,
          $sformatf("stream: releases over %0d cycles",
                    rel_cycles.size() ? rel_cycles[rel_cycles.size()-1] - rel_cycles[0] : 0));
    rels.delete();
    rel_cycles.delete();

    // Stored bit errors: one corrected, two logged as uncorrectable
    x = line_addr(5, 3);
    flip_row(1, 1, 2048'(1) << 3);
    lookup(0, x, 40);
    settle();
    check(evts.size() == 1 && evts[0].etype == ERR_SF_CORR, "single-bit error corrected");
    evts.delete();
    expect_rel(40, "read after a corrected error");
    flip_row(1, 1, 2048'(3) << 60);
    snoop(OP_SNP_SHARED, x, node(0), 40);
    settle();
    check(evts.size() == 1 && evts[0].etype == ERR_SF_UNCORR, "double-bit error");
    evts.delete();
    expect_flt(4'b0001, "snoop that finds an uncorrectable way");
    expect_load(4'b1110, OP_SNP_SHARED, "snoop that finds an uncorrectable way goes to all");
    loads.delete();
    complete(0, x, 40);
    settle();

    // Silent home: the requester gets DATA_ERR after the timeout. Every
    // read above that never saw its snoop (the stream and the capacity
    // miss) times out as well on its longer timer, and the snoop of the
    // last read of x, whose copies were never answered, ends with RSP_ERR
    // for agents 1 to 3 and a cancel of its copies.
    timeout = 16'd2;
    y = line_addr(9, 50);
    lookup(0, y, 41);
    step(1800);
    expect_rel(41, "read before timeout");
    begin
      int data_errs;
      int own;
      int rsp_errs;
      data_errs = 0;
      own = 0;
      rsp_errs = 0;
      foreach (gens[i]) begin
        if (gens[i].hdr.opcode == OP_DATA_ERR && gens[i].hdr.status == ST_TIMEOUT) data_errs++;
        if (gens[i].hdr.opcode == OP_DATA_ERR && gens[i].hdr.dst_id == node(0) &&
            gens[i].hdr.txn_id == TXN_W'(41) && gens[i].hdr.addr == y) own++;
        if (gens[i].hdr.opcode == OP_RSP_ERR && gens[i].hdr.dst_id == HOME &&
            gens[i].hdr.txn_id == TXN_W'(40) && gens[i].hdr.agent_mask == 32'b1110) rsp_errs++;
      end
      check(own == 1 && data_errs == 34 && rsp_errs == 1 && gens.size() == 35,
            $sformatf("timeouts: %0d DATA_ERR for the read, %0d in all, %0d RSP_ERR, %0d messages",
                      own, data_errs, rsp_errs, gens.size()));
      check(evts.size() == 35 && evts[0].etype == ERR_TRK_TIMEOUT,
            $sformatf("timeouts logged: %0d", evts.size()));
      check(cancels == 1, $sformatf("cancels: %0d", cancels));
    end
    gens.delete();
    evts.delete();
    timeout = '0;

    // Array errors on every row read while many entries time out: timeout
    // events wait behind the array errors and none is lost. The 12 reads
    // that time out and the stream both alternate sub-banks, so they run
    // with no bubble and nearly every cycle reports an array error. The 12
    // reads fall due while the stream is taken, and its own reads later.
    timeout = 16'd4;
    for (int i = 0; i < 12; i++) lookup(i % 4, line_addr(600 + i, 60 + i), i);
    settle();
    rels.delete();
    for (int i = 0; i < 12; i++) flip_row((60 + i) % 2, (60 + i) / 2, 2048'(1) << 5);
    for (int i = 0; i < 60; i++) flip_row((100 + i) % 2, (100 + i) / 2, 2048'(1) << 7);
    evts.delete();
    gens.delete();
    timeout = 16'd1;
    fork
      begin
        for (int i = 0; i < 60; i++) begin
          lkp_op = op(COP_LOOKUP, OP_RD_SHARED, line_addr(700 + i, 100 + i), node(i % 4),
                      HOME, TXN_W'(i), '0, i);
          do @(negedge clk); while (!lkp_ready);
          step(1);
        end
        lkp_op = '0;
      end
    join
    step(1500);
    timeout = '0;
    begin
      int corr;
      int tmo;
      corr = 0;
      tmo = 0;
      foreach (evts[i]) begin
        if (evts[i].etype == ERR_SF_CORR) corr++;
        if (evts[i].etype == ERR_TRK_TIMEOUT) tmo++;
      end
      check(corr == 72 && tmo == 72 && evts.size() == 144 && gens.size() == 72 &&
            rels.size() == 60,
            $sformatf("error events: %0d corrected, %0d timeouts, %0d in all, %0d DATA_ERR, %0d releases",
                      corr, tmo, evts.size(), gens.size(), rels.size()));
    end
    evts.delete();
    gens.delete();
    rels.delete();

    // Releases held back: the core stops taking Lookups once the release
    // queue and the Lookups in flight would fill it, and loses none
    rel_ready = 1'b0;
    fork
      begin
        for (int i = 0; i < 20; i++) begin
          lkp_op = op(COP_LOOKUP, OP_RD_SHARED, line_addr(500 + i, 160 + i), node(i % 4), HOME,
                      TXN_W'(i), '0, i);
          do @(negedge clk); while (!lkp_ready);
          step(1);
        end
        lkp_op = '0;
      end
      begin
        step(60);
        rel_ready = 1'b1;
      end
    join
    settle();
    check(rels.size() == 20, $sformatf("held releases: %0d of 20", rels.size()));
    foreach (rels[i]) begin
      check(rels[i].slot == IBUF_PTR_W'(i) && !rels[i].drop, "held releases in order");
    end
    rels.delete();
    rel_cycles.delete();

    // Reset in mid-traffic. A Lookup offered from the first cycle after the
    // reset is taken only once the sweep is done, and is then released.
    fork
      begin
        for (int i = 0; i < 8; i++) begin
          lkp_op = op(COP_LOOKUP, OP_RD_SHARED, line_addr(900 + i, 200 + i), node(i % 4), HOME,
                      TXN_W'(i), '0, i);
          do @(negedge clk); while (!lkp_ready);
          step(1);
        end
      end
      begin
        step(4);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    lkp_op = '0;
    step(3);
    rst_n = 1'b1;
    lkp_op = op(COP_LOOKUP, OP_RD_SHARED, line_addr(950, 210), node(1), HOME, TXN_W'(60), '0, 60);
    rels.delete();
    begin
      int taken_cycle;
      int done_cycle;
      taken_cycle = -1;
      done_cycle = -1;
      while (taken_cycle < 0) begin
        @(negedge clk);
        if (init_done && done_cycle < 0) done_cycle = cycle;
        if (lkp_ready) taken_cycle = cycle;
        if (cycle > 2000 + first_cycle + 100000) break;
      end
      step(1);
      lkp_op = '0;
      check(taken_cycle >= 0 && done_cycle >= 0 && taken_cycle >= done_cycle,
            $sformatf("Lookup after reset taken in cycle %0d, sweep done in cycle %0d",
                      taken_cycle, done_cycle));
    end
    settle();
    expect_rel(60, "Lookup after reset");

    step(20);
    if (errors == 0) $display("TEST PASSED %s", label);
    else $error("TEST FAILED %s with %0d errors", label, errors);
    $finish;
  end

  initial begin
    #200000;
    $error("ERROR watchdog: the test did not finish in 100000 cycles");
    $finish;
  end

endmodule
