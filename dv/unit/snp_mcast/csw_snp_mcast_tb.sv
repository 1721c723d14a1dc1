// Unit testbench of csw_snp_mcast with models of the core and the egress rings

module csw_snp_mcast_tb
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 16,
    parameter int unsigned NUM_AGENTS = 16
);

  localparam int ENTRIES = TRK_ENTRIES;
  localparam int MAX_ERRORS = 20;
  localparam int RUN_CYCLES = 20000;
  localparam int DRAIN_LIMIT = 5000;

  logic clk;
  logic rst_n;
  mc_load_t load;
  mc_cancel_t cancel;
  agent_cfg_t [MAX_AGENTS-1:0] agent_cfg;
  hdr_t copy_hdr;
  logic [NUM_PORTS-1:0] copy_valid;
  logic [1:0] copy_cancel[NUM_PORTS];
  logic [NUM_PORTS-1:0] copy_pop;

  csw_snp_mcast #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_AGENTS(NUM_AGENTS)
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .load_i       (load),
      .cancel_i     (cancel),
      .agent_cfg_i  (agent_cfg),
      .copy_hdr_o   (copy_hdr),
      .copy_valid_o (copy_valid),
      .copy_cancel_o(copy_cancel),
      .copy_pop_i   (copy_pop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Knobs, per mille
  string test_name;
  int seed;
  int p_load;
  int p_cancel;
  int p_take[NUM_PORTS];
  int stalled_port;

  int errors;
  int cycle;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
    if (errors >= MAX_ERRORS) begin
      $display("TEST FAILED %s", test_name);
      $finish;
    end
  endtask

  function automatic int urand(int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  // Core model: the load of each entry and the copies still owed
  logic busy[ENTRIES];
  hdr_t snoop[ENTRIES];
  logic [MAX_AGENTS-1:0] owed[ENTRIES];
  // A cancelled load's copies may still leave up to the cycle the egress
  // sees the cancel, two cycles after the core gave it
  logic [MAX_AGENTS-1:0] old_mask[ENTRIES];
  logic [MAX_AGENTS-1:0] old_owed[ENTRIES];
  int old_until[ENTRIES];
  int loads, copies, cancels, late_copies;

  // Egress rings of the model, with reports one cycle late
  hdr_t ring_hdr[NUM_PORTS][2];
  bit ring_valid[NUM_PORTS][2];
  bit ring_wr[NUM_PORTS];
  bit ring_rd[NUM_PORTS];
  bit report_pop[NUM_PORTS];

  function automatic int agent_of_node(logic [NODE_W-1:0] node);
    for (int a = 0; a < NUM_AGENTS; a++) begin
      if (agent_cfg[a].valid && agent_cfg[a].node == node) return a;
    end
    return -1;
  endfunction

  // Every copy is checked against the load it came from
  task automatic check_copy(int port, hdr_t h);
    int a;
    int e;
    a = agent_of_node(h.dst_id);
    e = int'(h.agent_mask[7:0]);
    if (a < 0) begin
      fail($sformatf("copy to unknown node %0d", h.dst_id));
      return;
    end
    if (int'(agent_cfg[a].port) != port) fail($sformatf("copy for agent %0d on port %0d", a, port));
    if (e >= ENTRIES) begin
      fail($sformatf("copy of entry %0d", e));
      return;
    end
    if (h.agent_mask == old_mask[e] && old_owed[e][a]) begin
      if (cycle > old_until[e]) fail($sformatf("copy of entry %0d sent after its cancel", e));
      old_owed[e][a] = 1'b0;
      late_copies++;
      return;
    end
    if (!busy[e] || h.agent_mask != snoop[e].agent_mask) begin
      fail($sformatf("copy of entry %0d that is not loaded", e));
      return;
    end
    if (!owed[e][a]) fail($sformatf("copy of entry %0d to agent %0d not owed", e, a));
    if (h.opcode != snoop[e].opcode || h.src_id != snoop[e].src_id ||
        h.txn_id != snoop[e].txn_id || h.addr != snoop[e].addr ||
        h.orig_id != snoop[e].orig_id || h.agent_mask != snoop[e].agent_mask) begin
      fail($sformatf("copy of entry %0d differs from its snoop", e));
    end
    if (!h.mcast || h.len != 0 || h.status != ST_OK || h.poison || h.ordered) begin
      fail($sformatf("copy of entry %0d has wrong fixed fields", e));
    end
    owed[e][a] = 1'b0;
    copies++;
  endtask

  task automatic free_if_done(int e);
    if (busy[e] && owed[e] == '0) begin
      busy[e] = 1'b0;
    end
  endtask

  // The core closes a cancelled entry at once and may load it again
  task automatic cancel_entry(int e);
    cancel.valid = 1'b1;
    cancel.entry = TRK_IDX_W'(e);
    old_mask[e] = snoop[e].agent_mask;
    old_owed[e] = owed[e];
    old_until[e] = cycle + 1;
    owed[e] = '0;
    busy[e] = 1'b0;
    cancels++;
  endtask

  // One cycle of the egress rings: take or drop the head, then push
  task automatic egress_step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      bit rd;
      rd = ring_rd[p];
      copy_pop[p] = report_pop[p];
      report_pop[p] = 1'b0;
      if (ring_valid[p][rd]) begin
        if (copy_cancel[p][rd]) begin
          ring_valid[p][rd] = 1'b0;
          ring_rd[p] = !rd;
          report_pop[p] = 1'b1;
        end else if (urand(1000) < p_take[p]) begin
          check_copy(p, ring_hdr[p][rd]);
          free_if_done(int'(ring_hdr[p][rd].agent_mask[7:0]));
          ring_valid[p][rd] = 1'b0;
          ring_rd[p] = !rd;
          report_pop[p] = 1'b1;
        end
      end
      if (copy_valid[p]) begin
        if (ring_valid[p][ring_wr[p]]) fail($sformatf("push into a full slot of port %0d", p));
        ring_hdr[p][ring_wr[p]] = copy_hdr;
        ring_valid[p][ring_wr[p]] = 1'b1;
        ring_wr[p] = !ring_wr[p];
      end
    end
  endtask

  // One cycle of the core: a cancel, then a load
  task automatic core_step(bit allow_new);
    load = '0;
    cancel = '0;
    if (!allow_new) return;
    if (urand(1000) < p_cancel) begin
      int e;
      e = urand(ENTRIES);
      if (busy[e]) cancel_entry(e);
    end
    // An entry is loaded again a cycle after its cancel at the earliest
    if (urand(1000) < p_load) begin
      int e;
      e = urand(ENTRIES);
      if (!busy[e] && !(cancel.valid && int'(cancel.entry) == e)) begin
        logic [MAX_AGENTS-1:0] targets;
        hdr_t h;
        targets = '0;
        for (int a = 0; a < NUM_AGENTS; a++) targets[a] = urand(4) == 0;
        if (targets == '0) targets[urand(NUM_AGENTS)] = 1'b1;
        h = '0;
        h.opcode = opcode_e'(5'd8 + urand(4));
        h.dst_id = NODE_BCAST;
        h.src_id = NODE_W'(urand(40));
        h.txn_id = TXN_W'(urand(4096));
        h.addr = {$urandom(), 8'($urandom())};
        h.orig_id = NODE_W'(urand(40));
        h.agent_mask = {24'($urandom()), 8'(e)};
        if (h.agent_mask == old_mask[e]) h.agent_mask[8] = !h.agent_mask[8];
        load.valid = 1'b1;
        load.entry = TRK_IDX_W'(e);
        load.targets = targets;
        load.hdr = h;
        busy[e] = 1'b1;
        snoop[e] = h;
        owed[e] = targets;
        loads++;
      end
    end
  endtask

  function automatic bit all_idle();
    for (int e = 0; e < ENTRIES; e++) if (busy[e]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mc_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    loads = 0;
    copies = 0;
    cancels = 0;
    late_copies = 0;
    stalled_port = -1;
    p_load = 300;
    p_cancel = 0;
    for (int p = 0; p < NUM_PORTS; p++) p_take[p] = 200 + urand(800);
    if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "stall") begin
      // One port never takes: every other copy must still leave
      stalled_port = urand(NUM_PORTS);
      p_take[stalled_port] = 0;
      p_cancel = 20;
    end else if (test_name.substr(test_name.len() - 6, test_name.len() - 1) == "cancel") begin
      p_cancel = 200;
    end

    // Agents, several per port when there are more agents than ports
    agent_cfg = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agent_cfg[a].valid = 1'b1;
      agent_cfg[a].node = NODE_W'(a + 3);
      agent_cfg[a].port = PORT_W'((a * 5 + 1) % NUM_PORTS);
    end
    for (int e = 0; e < ENTRIES; e++) begin
      busy[e] = 1'b0;
      owed[e] = '0;
      old_mask[e] = '0;
      old_owed[e] = '0;
      old_until[e] = 0;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      ring_valid[p] = '{1'b0, 1'b0};
      ring_wr[p] = 1'b0;
      ring_rd[p] = 1'b0;
      report_pop[p] = 1'b0;
    end
    load = '0;
    cancel = '0;
    copy_pop = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      egress_step();
      #1;
      core_step(1'b1);
      // Copies for the stalled port cannot leave, so its entries are
      // cancelled, and the rest must keep moving
      if (stalled_port >= 0 && cycle % 500 == 499 && copies == 0) fail("no copy left while one port stalls");
    end

    // Drain: cancel whatever is stuck behind the stalled port
    p_load = 0;
    for (int c = 0; c < DRAIN_LIMIT && !all_idle(); c++) begin
      @(posedge clk);
      #1;
      cycle++;
      egress_step();
      #1;
      core_step(1'b0);
      cancel = '0;
      for (int e = 0; e < ENTRIES; e++) begin
        if (busy[e] && (stalled_port >= 0 || c > DRAIN_LIMIT / 2)) begin
          cancel_entry(e);
          break;
        end
      end
    end
    if (!all_idle()) fail("entries still busy after the drain");
    if (loads < 100 || copies < 100) fail($sformatf("too little traffic: %0d loads, %0d copies", loads, copies));

    $display("%s: %0d loads, %0d copies, %0d cancels, %0d copies sent before their cancel", test_name,
             loads, copies, cancels, late_copies);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $finish;
  end

endmodule
