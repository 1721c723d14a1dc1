// Unit testbench of csw_coh_net with port, egress and slice models

module csw_coh_net_tb
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS  = 16,
    parameter int unsigned NUM_AGENTS = 16
);

  localparam int NUM_GROUPS = 3;
  localparam int MAX_ERRORS = 20;
  localparam int RUN_CYCLES = 20000;
  localparam int DRAIN_LIMIT = 2000;
  // Updates and snoops must move within this many cycles while Lookups
  // stall, and so must Lookups to a slice that is not blocked
  localparam int UPDATE_BOUND = 400;
  localparam int PORT_LOOKUPS = 4;

  logic clk;
  logic rst_n;
  coh_op_t op[NUM_PORTS];
  logic op_ready[NUM_PORTS];
  coh_op_t op_lkp[NUM_PORTS][NUM_SLICES];
  logic [NUM_SLICES-1:0] op_lkp_ready[NUM_PORTS];
  depart_t depart[NUM_PORTS];
  logic cmp_hold[NUM_PORTS];
  coh_rel_t rel[NUM_PORTS];
  agent_cfg_t [MAX_AGENTS-1:0] agent_cfg;
  coh_op_t upd_op[NUM_SLICES];
  coh_op_t snp_op[NUM_SLICES];
  coh_op_t lkp_op[NUM_SLICES];
  logic [NUM_SLICES-1:0] upd_ready;
  logic [NUM_SLICES-1:0] snp_ready;
  logic [NUM_SLICES-1:0] lkp_ready;
  slice_rel_t slice_rel[NUM_SLICES];
  logic [NUM_SLICES-1:0] slice_rel_ready;

  csw_coh_net #(
      .NUM_PORTS (NUM_PORTS),
      .NUM_AGENTS(NUM_AGENTS)
  ) dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .op_i             (op),
      .op_ready_o       (op_ready),
      .op_lkp_i         (op_lkp),
      .op_lkp_ready_o   (op_lkp_ready),
      .depart_i         (depart),
      .cmp_hold_o       (cmp_hold),
      .rel_o            (rel),
      .agent_cfg_i      (agent_cfg),
      .upd_op_o         (upd_op),
      .upd_ready_i      (upd_ready),
      .snp_op_o         (snp_op),
      .snp_ready_i      (snp_ready),
      .lkp_op_o         (lkp_op),
      .lkp_ready_i      (lkp_ready),
      .slice_rel_i      (slice_rel),
      .slice_rel_ready_o(slice_rel_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string test_name;
  int seed;
  int errors;
  int cycle;
  int p_op;
  int p_depart;
  int p_rel;
  int p_lkp_ready;
  bit lkp_stall;
  // The block test never takes a Lookup of slice 0 until the drain
  bit lkp_block;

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

  function automatic int group_of(cop_e kind);
    if (kind == COP_LOOKUP) return 2;
    if (kind == COP_SNOOP) return 1;
    return 0;
  endfunction

  // Expected operations per (slice, group), keyed by the unique line address
  int expect_cycle[longint];
  int expect_queue[longint];
  coh_op_t expect_op[longint];
  longint last_seen[NUM_PORTS][NUM_SLICES][NUM_GROUPS];
  longint next_id;
  int ops_sent, ops_seen, completes_made, completes_seen, rels_made, rels_seen;

  // Port models: a held operation of another kind, and a queue of Lookups
  // per slice whose head is held
  coh_op_t offer[NUM_PORTS];
  coh_op_t lookups[NUM_PORTS][NUM_SLICES][$];
  int lookup_made[NUM_PORTS][NUM_SLICES][$];
  depart_t depart_pipe[NUM_PORTS][2];

  function automatic coh_op_t new_op(int port, cop_e kind);
    coh_op_t o;
    o = '0;
    o.valid = 1'b1;
    o.kind = kind;
    o.port = PORT_W'(port);
    o.slot = IBUF_PTR_W'(urand(64));
    o.gen = 1'(urand(2));
    o.hdr.opcode = opcode_e'(urand(32));
    o.hdr.src_id = NODE_W'(urand(64));
    o.hdr.txn_id = TXN_W'(urand(4096));
    next_id++;
    o.hdr.addr = {next_id[37:0], 2'(urand(NUM_SLICES))};
    return o;
  endfunction

  task automatic expect_add(coh_op_t o);
    longint key;
    key = longint'(o.hdr.addr);
    expect_cycle[key] = cycle;
    expect_queue[key] = int'(o.hdr.addr[1:0]) * NUM_GROUPS + group_of(o.kind);
    expect_op[key] = o;
  endtask

  // Handshakes are sampled before the clock edge
  bit xfer[NUM_PORTS];
  bit lkp_xfer[NUM_PORTS][NUM_SLICES];
  bit taken[NUM_SLICES][NUM_GROUPS];
  coh_op_t taken_op[NUM_SLICES][NUM_GROUPS];

  task automatic sample_step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      xfer[p] = offer[p].valid && op_ready[p];
      for (int s = 0; s < NUM_SLICES; s++) lkp_xfer[p][s] = op_lkp[p][s].valid && op_lkp_ready[p][s];
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      taken[s][0] = upd_op[s].valid && upd_ready[s];
      taken[s][1] = snp_op[s].valid && snp_ready[s];
      taken[s][2] = lkp_op[s].valid && lkp_ready[s];
      taken_op[s][0] = upd_op[s];
      taken_op[s][1] = snp_op[s];
      taken_op[s][2] = lkp_op[s];
    end
  endtask

  task automatic port_step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (xfer[p]) begin
        expect_add(offer[p]);
        ops_sent++;
        offer[p] = '0;
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (lkp_xfer[p][s]) begin
          int made;
          made = lookup_made[p][s].pop_front();
          if (lkp_block && s != 0 && cycle - made > UPDATE_BOUND) begin
            fail($sformatf("port %0d: Lookup to slice %0d waited %0d cycles while slice 0 was blocked",
                           p, s, cycle - made));
          end
          expect_add(lookups[p][s].pop_front());
          ops_sent++;
        end
      end
    end
  endtask

  task automatic port_drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (urand(1000) < p_op) begin
        cop_e kind;
        kind = cop_e'(urand(6));
        if (kind == COP_COMPLETE) kind = COP_COUNT;
        if (kind == COP_LOOKUP) begin
          coh_op_t o;
          int s;
          o = new_op(p, COP_LOOKUP);
          s = int'(o.hdr.addr[1:0]);
          if (lookups[p][s].size() < PORT_LOOKUPS) begin
            lookups[p][s].push_back(o);
            lookup_made[p][s].push_back(cycle);
          end
        end else if (!offer[p].valid) begin
          offer[p] = new_op(p, kind);
        end
      end
      op[p] = offer[p];
      for (int s = 0; s < NUM_SLICES; s++) begin
        op_lkp[p][s] = lookups[p][s].size() != 0 ? lookups[p][s][0] : '0;
      end
    end
  endtask

  // Departures, one per cycle per port at most. A tail that wins tx while
  // the hold is low is reported two cycles later, as the egress does.
  task automatic depart_drive();
    for (int p = 0; p < NUM_PORTS; p++) begin
      depart[p] = depart_pipe[p][1];
      depart_pipe[p][1] = depart_pipe[p][0];
      depart_pipe[p][0] = '0;
      if (!cmp_hold[p] && urand(1000) < p_depart) begin
        hdr_t h;
        bit is_agent;
        int agent;
        h = '0;
        h.opcode = urand(2) ? OP_CMP_DATA : (urand(2) ? OP_DATA_ERR : opcode_e'(urand(32)));
        agent = urand(NUM_AGENTS + 4);
        is_agent = agent < NUM_AGENTS;
        h.dst_id = is_agent ? agent_cfg[agent].node : NODE_W'(50 + urand(8));
        h.txn_id = TXN_W'(urand(4096));
        next_id++;
        h.addr = {next_id[37:0], 2'(urand(NUM_SLICES))};
        h.len = LEN_W'(urand(3));
        depart_pipe[p][0].valid = 1'b1;
        depart_pipe[p][0].src_port = PORT_W'(urand(NUM_PORTS));
        depart_pipe[p][0].egr_port = PORT_W'(p);
        depart_pipe[p][0].hdr = h;
        if (is_agent && (h.opcode == OP_CMP_DATA || h.opcode == OP_DATA_ERR)) begin
          coh_op_t o;
          o = '0;
          o.valid = 1'b1;
          o.kind = COP_COMPLETE;
          o.port = PORT_W'(p);
          o.hdr.opcode = h.opcode;
          o.hdr.dst_id = h.dst_id;
          o.hdr.txn_id = h.txn_id;
          o.hdr.addr = h.addr;
          expect_add(o);
          completes_made++;
        end
      end
    end
  endtask

  // Slice models: take queue heads and check them
  task automatic check_taken(int s, int g, coh_op_t o);
    longint key;
    key = longint'(o.hdr.addr);
    if (!expect_op.exists(key)) begin
      fail($sformatf("slice %0d queue %0d: unexpected operation %h", s, g, o.hdr.addr));
      return;
    end
    if (expect_queue[key] != s * NUM_GROUPS + g) begin
      fail($sformatf("operation %h in slice %0d queue %0d", o.hdr.addr, s, g));
    end
    if (o.kind != expect_op[key].kind || o.port != expect_op[key].port ||
        o.hdr.addr != expect_op[key].hdr.addr || o.hdr.txn_id != expect_op[key].hdr.txn_id ||
        o.hdr.opcode != expect_op[key].hdr.opcode ||
        (o.kind == COP_COMPLETE ? o.hdr.dst_id != expect_op[key].hdr.dst_id :
         (o.slot != expect_op[key].slot || o.gen != expect_op[key].gen ||
          o.hdr.src_id != expect_op[key].hdr.src_id))) begin
      fail($sformatf("operation %h changed on the way", o.hdr.addr));
    end
    if (g != 2 && cycle - expect_cycle[key] > UPDATE_BOUND) begin
      fail($sformatf("operation %h took %0d cycles", o.hdr.addr, cycle - expect_cycle[key]));
    end
    // Operations of one port keep their order within a queue
    if (o.kind != COP_COMPLETE) begin
      if (key < last_seen[o.port][s][g]) fail($sformatf("operation %h out of order", o.hdr.addr));
      last_seen[o.port][s][g] = key;
    end
    if (o.kind == COP_COMPLETE) completes_seen++;
    else ops_seen++;
    expect_op.delete(key);
    expect_queue.delete(key);
    expect_cycle.delete(key);
  endtask

  task automatic slice_step();
    for (int s = 0; s < NUM_SLICES; s++) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (taken[s][g]) check_taken(s, g, taken_op[s][g]);
      end
    end
  endtask

  task automatic slice_drive(bit drain);
    for (int s = 0; s < NUM_SLICES; s++) begin
      upd_ready[s] = drain || urand(1000) < 700;
      snp_ready[s] = drain || urand(1000) < 700;
      lkp_ready[s] = drain || (!lkp_stall && !(lkp_block && s == 0) && urand(1000) < p_lkp_ready);
    end
  endtask

  // Releases: each (port, slot, gen) is outstanding once at a time
  bit rel_out[NUM_PORTS][2][64];
  bit rel_drop[NUM_PORTS][2][64];

  task automatic release_step();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (rel[p].valid) begin
        if (!rel_out[p][rel[p].gen][rel[p].slot]) begin
          fail($sformatf("port %0d: release of slot %0d gen %0d not made", p, rel[p].slot, rel[p].gen));
        end else begin
          if (rel[p].drop != rel_drop[p][rel[p].gen][rel[p].slot]) fail("release verdict changed");
          rel_out[p][rel[p].gen][rel[p].slot] = 1'b0;
          rels_seen++;
        end
      end
    end
  endtask

  task automatic release_drive(bit allow);
    for (int s = 0; s < NUM_SLICES; s++) begin
      slice_rel[s] = '0;
      if (allow && urand(1000) < p_rel) begin
        int p, slot, gen;
        bit clash;
        p = urand(NUM_PORTS);
        slot = urand(64);
        gen = urand(2);
        clash = rel_out[p][gen][slot];
        for (int t = 0; t < s; t++) begin
          if (slice_rel[t].valid && int'(slice_rel[t].port) == p && int'(slice_rel[t].slot) == slot &&
              int'(slice_rel[t].gen) == gen) clash = 1'b1;
        end
        if (!clash) begin
          slice_rel[s].valid = 1'b1;
          slice_rel[s].drop = 1'(urand(2));
          slice_rel[s].port = PORT_W'(p);
          slice_rel[s].slot = IBUF_PTR_W'(slot);
          slice_rel[s].gen = 1'(gen);
          rel_out[p][gen][slot] = 1'b1;
          rel_drop[p][gen][slot] = slice_rel[s].drop;
          rels_made++;
        end
      end
    end
  endtask

  function automatic bit lookups_done();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int s = 0; s < NUM_SLICES; s++) if (lookups[p][s].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit releases_done();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int g = 0; g < 2; g++)
        for (int k = 0; k < 64; k++) if (rel_out[p][g][k]) return 1'b0;
    return 1'b1;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "net_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_id = 0;
    ops_sent = 0;
    ops_seen = 0;
    completes_made = 0;
    completes_seen = 0;
    rels_made = 0;
    rels_seen = 0;
    p_op = 300;
    p_depart = 150;
    p_rel = 300;
    p_lkp_ready = 600;
    lkp_stall = 1'b0;
    lkp_block = test_name.substr(test_name.len() - 5, test_name.len() - 1) == "block";
    if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "stall") begin
      p_op = 500;
    end else if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "burst") begin
      p_rel = 1000;
      p_op = 800;
      p_depart = 800;
    end

    agent_cfg = '0;
    for (int a = 0; a < NUM_AGENTS; a++) begin
      agent_cfg[a].valid = 1'b1;
      agent_cfg[a].node = NODE_W'(a + 2);
      agent_cfg[a].port = PORT_W'(a % NUM_PORTS);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      offer[p] = '0;
      op[p] = '0;
      for (int s = 0; s < NUM_SLICES; s++) op_lkp[p][s] = '0;
      depart[p] = '0;
      depart_pipe[p][0] = '0;
      depart_pipe[p][1] = '0;
      for (int s = 0; s < NUM_SLICES; s++)
        for (int g = 0; g < NUM_GROUPS; g++) last_seen[p][s][g] = -1;
      for (int g = 0; g < 2; g++)
        for (int k = 0; k < 64; k++) rel_out[p][g][k] = 1'b0;
    end
    for (int s = 0; s < NUM_SLICES; s++) slice_rel[s] = '0;
    upd_ready = '0;
    snp_ready = '0;
    lkp_ready = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      // The stall test holds every Lookup queue for long stretches
      if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "stall") begin
        lkp_stall = (cycle / 2000) % 2 == 0;
      end
      @(negedge clk);
      sample_step();
      @(posedge clk);
      #1;
      port_step();
      slice_step();
      release_step();
      port_drive();
      depart_drive();
      slice_drive(1'b0);
      release_drive(1'b1);
    end

    // Drain
    p_op = 0;
    p_depart = 0;
    lkp_stall = 1'b0;
    lkp_block = 1'b0;
    for (int c = 0; c < DRAIN_LIMIT; c++) begin
      @(negedge clk);
      sample_step();
      @(posedge clk);
      #1;
      cycle++;
      port_step();
      slice_step();
      release_step();
      port_drive();
      depart_drive();
      slice_drive(1'b1);
      release_drive(1'b0);
      if (expect_op.num() == 0 && releases_done() && lookups_done() && c > 20) break;
    end
    if (expect_op.num() != 0) fail($sformatf("%0d operations never reached a slice", expect_op.num()));
    if (!lookups_done()) fail("Lookups never taken from the ports");
    if (!releases_done()) fail("releases never delivered");
    if (ops_seen < 1000 || completes_seen < 100 || rels_seen < 1000) fail("too little traffic");

    $display("%s: %0d operations, %0d completes, %0d releases", test_name, ops_seen,
             completes_seen, rels_seen);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $finish;
  end

endmodule
