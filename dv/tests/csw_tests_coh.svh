// Coherent top-level tests, selected by +test=coh_*
class csw_tests_coh extends csw_test_base;

  // Filter pipeline passes of a caching read with no sharer, with and
  // without the home's snoop
  localparam int READ_PASSES = 3;
  localparam int LOOKUP_PASSES = 2;
  // Reads a slice in the Lookup burst of the filter rate test, below the
  // 128 REQ entries of a slice
  localparam int LOOKUP_BURST = 120;
  // Reads a slice in the whole-flow stream of the filter rate tests, and the
  // cycles cut from each end of it before the rate is taken
  localparam int PERF_STREAM = 900;
  localparam int PERF_READERS = 2;
  localparam int PERF_WARM = 300;
  localparam int PERF_TAIL = 300;

  csw_coh_agent agent[$];
  csw_coh_home  home[$];
  csw_coh_io    io[$];

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  // Line of a given slice, set and tag. The slice is taken from the two low
  // bits of the line address and the set from the bits above them.
  function int sets_per_bank();
    return cfg.sf_entries / NUM_SLICES / 16;
  endfunction

  function logic [ADDR_W-1:0] line_addr(int slice, int set, int tag);
    logic [ADDR_W-1:0] addr = (longint'(tag) * sets_per_bank() + set) * NUM_SLICES + slice;
    return addr;
  endfunction

  // Devices: caching agents on the low ports, homes with two links each,
  // then two I/O agents
  task coh_build(int lines);
    int home_ports = (cfg.num_ports == 8) ? 2 : ((cfg.num_ports == 16) ? 4 : 6);
    int first_home;
    int io_first = cfg.num_ports - 2;
    int count;
    int homes[$];
    logic [ADDR_W-1:0] pool[$];

    first_home = io_first - home_ports;
    count = (first_home < cfg.num_agents) ? first_home : cfg.num_agents;
    plan_identity_routes();
    // Two homes at least: the 8-port build has two with one link each
    for (int p = first_home; p < io_first; p += (cfg.num_ports == 8) ? 1 : 2) begin
      int ports[$];
      csw_coh_home h;
      ports.push_back(p);
      if (cfg.num_ports != 8) begin
        ports.push_back(p + 1);
        route_plan[p] = route_value(p, p + 1, 0, 0, 4'b0011);
        route_plan[p + 1] = route_value(p + 1, p, 0, 0, 4'b0011);
      end
      h = new(env, $sformatf("home%0d", p), p, ports);
      env.add_device(h);
      env.coh.homes.push_back(h);
      home.push_back(h);
      homes.push_back(p);
    end
    for (int i = 0; i < lines; i++) pool.push_back(line_addr(i % NUM_SLICES, 3 + i / NUM_SLICES, 1));
    for (int p = 0; p < count; p++) begin
      int ports[$] = '{p};
      csw_coh_agent a = new(env, $sformatf("agent%0d", p), p, ports, homes);
      foreach (pool[i]) a.pool.push_back(pool[i]);
      env.add_device(a);
      env.coh.agents.push_back(a);
      agent.push_back(a);
    end
    for (int p = io_first; p < cfg.num_ports; p++) begin
      int ports[$] = '{p};
      csw_coh_io d = new(env, $sformatf("io%0d", p), p, ports, homes);
      foreach (pool[i]) d.pool.push_back(pool[i]);
      env.add_device(d);
      io.push_back(d);
    end
  endtask

  task program_agents();
    foreach (agent[a]) begin
      apb_write(env.reg_agent[a], (32'(agent[a].node) & 32'h3F) | (32'(agent[a].ports[0]) << 8) |
                                  32'h8000_0000);
    end
  endtask

  task wait_init_done(int limit = 20000);
    logic [31:0] value;
    int          waited = 0;
    do begin
      apb_read(env.reg_sf_status, value);
      waited += 4;
    end while (!value[0] && waited < limit);
    if (!value[0]) csw_log::error($sformatf("SF_STATUS.init_done not set after %0d cycles", limit));
  endtask

  // Links up, routes and agents written, sweep done; filter mode unless the
  // test stays in broadcast mode
  task coh_start(bit filter_mode = 1'b1);
    if (!cfg.filter_present) begin
      csw_log::error("this build has no snoop filter");
      return;
    end
    start_switch(1'b0);
    program_agents();
    wait_init_done();
    if (filter_mode) apb_write(env.reg_sf_ctrl, 32'h0);
  endtask

  task devices_on(bit on);
    foreach (agent[i]) agent[i].active = on;
    foreach (io[i]) io[i].active = on;
  endtask

  // Caching-agent link partner reset with some credits kept back, so that
  // the switch starts again from what the partner then grants
  task starve_port(int port, bit [NUM_CLASSES-1:0] ded_cls, bit shared);
    for (int c = 0; c < NUM_CLASSES; c++) env.port[port].crd_hold_cls[c] = ded_cls[c];
    env.port[port].crd_hold_shared = shared;
    env.port[port].partner_down_left = 12;
    wait_cycles(20);
    while (!env.port[port].up) wait_cycles(1);
    wait_cycles(10);
  endtask

  task feed_port(int port);
    for (int c = 0; c < NUM_CLASSES; c++) env.port[port].crd_hold_cls[c] = 1'b0;
    env.port[port].crd_hold_shared = 1'b0;
  endtask

  task wait_line(csw_coh_agent a, logic [ADDR_W-1:0] addr, coh_state_e st, int limit = 4000);
    int waited = 0;
    if (csw_log::errors != 0) return;
    while (a.state_of(addr) != st && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (a.state_of(addr) != st) begin
      csw_log::error($sformatf("%s: line %0h in %s after %0d cycles, expected %s", a.name, addr,
                               a.state_of(addr).name(), limit, st.name()));
    end
  endtask

  // Until the line leaves its transient state
  task wait_stable(csw_coh_agent a, logic [ADDR_W-1:0] addr, int limit = 4000);
    int waited = 0;
    if (csw_log::errors != 0) return;
    while (!(a.state_of(addr) inside {CL_I, CL_S, CL_E, CL_M}) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (!(a.state_of(addr) inside {CL_I, CL_S, CL_E, CL_M})) begin
      csw_log::error($sformatf("%s: line %0h still in %s after %0d cycles", a.name, addr,
                               a.state_of(addr).name(), limit));
    end
  endtask

  task wait_held(csw_coh_home h, int count, int limit = 2000);
    int waited = 0;
    if (csw_log::errors != 0) return;
    while (h.held.size() < count && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (h.held.size() < count) begin
      csw_log::error($sformatf("%s: %0d requests arrived, expected %0d", h.name, h.held.size(), count));
    end
  endtask

  function void report_coh();
    int installs = 0;
    int bi = 0;
    int upgrade = 0;
    foreach (agent[i]) begin
      installs += agent[i].installs;
      bi += agent[i].bi_seen;
      upgrade += agent[i].bi_in_upgrade;
    end
    $display("COH %s: %0d installs, %0d copies, %0d RSP_FLT, %0d invariant checks, %0d BI_SNP (%0d in an upgrade), %0d BI_RSP",
             test_name, installs, env.coh.copies_seen, env.coh.flt_seen, env.coh.invariant_checks,
             bi, upgrade, env.coh.bi_responses);
  endfunction

  // Drain between steps; once a test has failed the rest only runs out, so
  // that a broken switch does not keep the test list waiting. Reads of a few
  // lines by many agents drain slowly, because every operation on one set
  // waits for the one ahead to leave the slice pipeline, so a long drain is
  // shown.
  task coh_drain();
    longint start = env.cycle;
    if (csw_log::errors != 0) return;
    drain(20000);
    if (csw_log::errors != 0) show_owed();
    else if (env.cycle - start > 3000) $display("COH drain took %0d cycles", env.cycle - start);
  endtask

  // Messages still owed, the oldest first, to show where a drain stuck
  function void show_owed();
    int shown = 0;
    int per_op[int];
    foreach (env.model.by_tag[tag]) begin
      csw_group g = env.model.by_tag[tag];
      bit [MAX_PORTS-1:0] ports = '0;
      int op = int'(g.msg.hdr.opcode);
      if (!g.armed || g.done || g.may_vanish || g.late_ok) continue;
      foreach (g.alt[i]) ports |= g.alt[i].ports;
      shown++;
      per_op[op] = per_op.exists(op) ? per_op[op] + 1 : 1;
      if (per_op[op] <= 6) begin
        $display("OWED tag %0d from port %0d vc %0d sent in cycle %0d, to ports %0h: %s", tag,
                 g.msg.src_port, g.msg.vc, g.msg.hdr_cycle, ports, hdr_str(g.msg.hdr));
      end
    end
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (!env.port[p].idle()) $display("OWED port %0d still has %0d messages to send", p, env.port[p].queued());
    end
    foreach (home[h]) begin
      foreach (home[h].active[addr]) begin
        $display("OWED %s: %s of line %0h from node %0d started in cycle %0d, covered %0h of %0h",
                 home[h].name, op_name(home[h].active[addr].req.opcode), addr,
                 home[h].active[addr].req.src_id, home[h].active[addr].start,
                 home[h].active[addr].covered, env.coh.configured());
      end
    end
    $display("OWED %0d messages, %0d home snoops open", shown, env.coh.open_snoops());
    env.coh.drain_check();
  endfunction

  task coh_end();
    devices_on(1'b0);
    end_checks();
    report_coh();
  endtask

  // Random coherent traffic, many agents on few lines
  task test_coh_random(int lines, int cycles, int stall);
    coh_build(lines);
    coh_start();
    set_stalls(stall, 4);
    set_sinks(8, 4);
    foreach (agent[i]) agent[i].issue_pct = 15;
    devices_on(1'b1);
    wait_cycles(cycles);
    coh_end();
    if (env.coh.copies_seen == 0 || env.coh.flt_seen == 0) begin
      csw_log::error("coherent traffic made no snoop copy or no RSP_FLT");
    end
  endtask

  // Broadcast mode from reset, then the exit procedure under traffic
  task test_coh_broadcast();
    logic [31:0] value;
    coh_build(6);
    coh_start(1'b0);
    apb_expect(env.reg_sf_status, 32'h2, 32'h2, "SF_STATUS.broadcast after reset");
    set_stalls(10, 4);
    devices_on(1'b1);
    wait_cycles(2000);

    // Exit: agents write back and drop their lines, then software clears it
    devices_on(1'b0);
    coh_drain();
    foreach (agent[i]) agent[i].flush();
    coh_drain();
    apb_write(env.reg_sf_ctrl, 32'h0);
    apb_expect(env.reg_sf_status, 32'h0, 32'h2, "SF_STATUS.broadcast after the exit");
    devices_on(1'b1);
    wait_cycles(2000);

    // Software enters broadcast mode again and leaves it once more
    apb_write(env.reg_sf_ctrl, 32'h1);
    apb_expect(env.reg_sf_status, 32'h2, 32'h2, "SF_STATUS.broadcast after entering");
    wait_cycles(800);
    devices_on(1'b0);
    coh_drain();
    foreach (agent[i]) agent[i].flush();
    coh_drain();
    apb_write(env.reg_sf_ctrl, 32'h0);
    devices_on(1'b1);
    wait_cycles(800);
    coh_end();
  endtask

  // Lines of one set of one slice, more of them than the set has ways
  function void set_pool(logic [ADDR_W-1:0] lines[$]);
    foreach (agent[i]) begin
      agent[i].pool.delete();
      foreach (lines[k]) agent[i].pool.push_back(lines[k]);
    end
    foreach (io[i]) begin
      io[i].pool.delete();
      foreach (lines[k]) io[i].pool.push_back(lines[k]);
    end
  endfunction

  // Capacity evictions under random traffic on one set, and the victim
  // chosen while its own sharer upgrades it
  task test_coh_capacity();
    logic [ADDR_W-1:0] lines[$];
    csw_coh_agent      a0;
    csw_coh_agent      a1;
    int                hits = 0;
    coh_build(4);
    coh_start();
    for (int t = 0; t < 20; t++) lines.push_back(line_addr(1, 5, 2 + t));
    set_pool(lines);
    foreach (agent[i]) begin
      agent[i].capacity = 12;
      agent[i].issue_pct = 20;
      agent[i].upgrade_pct = 50;
    end
    foreach (io[i]) io[i].issue_pct = 2;
    set_stalls(10, 4);
    devices_on(1'b1);
    wait_cycles(4000);
    devices_on(1'b0);
    coh_drain();

    // Directed: agents 0 and 2 share the 16 ways, agent 1 misses into the
    // set while agent 0 upgrades the least recently used line
    a0 = agent[0];
    a1 = agent[1];
    foreach (agent[i]) agent[i].flush();
    coh_drain();
    for (int round = 0; round < 8; round++) begin
      int                base = 40 + 20 * round;
      logic [ADDR_W-1:0] victim = line_addr(2, 9, base);
      for (int t = 0; t < 16; t++) begin
        agent[2].request(OP_RD_SHARED, line_addr(2, 9, base + t));
        wait_stable(agent[2], line_addr(2, 9, base + t));
        a0.request(OP_RD_SHARED, line_addr(2, 9, base + t));
        wait_stable(a0, line_addr(2, 9, base + t));
      end
      a1.request(OP_RD_SHARED, line_addr(2, 9, base + 16));
      wait_cycles(round);
      if (a0.state_of(victim) == CL_S) a0.request(OP_RD_OWN, victim);
      coh_drain();
      foreach (agent[i]) agent[i].flush();
      coh_drain();
    end
    coh_end();
    if (a0.bi_in_upgrade == 0) begin
      csw_log::error("no back-invalidate found its sharer in an upgrade");
    end
  endtask

  // Requests of one agent stuck behind a home that takes no requests while
  // a back-invalidate to that agent must complete
  task test_coh_bi_reqfull();
    logic [ADDR_W-1:0] set_lines[$];
    csw_coh_agent      a0;
    csw_coh_agent      a1;
    csw_coh_home       blocked;
    csw_coh_home       open;
    int                stuck_reads;
    int                bi_before;
    coh_build(4);
    coh_start();
    a0 = agent[0];
    a1 = agent[1];
    blocked = home[1];
    open = home[0];
    for (int t = 0; t < 17; t++) begin
      set_lines.push_back(line_addr(3, 11, 60 + t));
      env.coh.home_map[set_lines[t]] = open.node;
    end
    // Agent 0 fills the set
    for (int t = 0; t < 16; t++) begin
      a0.request(OP_RD_SHARED, set_lines[t]);
      wait_stable(a0, set_lines[t]);
    end
    // The other home takes no request and returns no request credit
    foreach (blocked.ports[i]) begin
      env.port[blocked.ports[i]].crd_hold_cls[CLS_REQ] = 1'b1;
      env.port[blocked.ports[i]].crd_hold_shared = 1'b1;
      env.port[blocked.ports[i]].partner_down_left = 12;
    end
    wait_cycles(40);
    // Reads to the blocked home on slices 0 to 2, so that slice 3 keeps
    // tracker entries for the read that evicts. The multistage fabric buffers
    // hundreds of released reads, so there the reads must also fill the
    // three slices' trackers and pending tables before they back up into
    // the port.
    stuck_reads = cfg.fabric ? 640 : 160;
    a0.max_outstanding = stuck_reads + 16;
    for (int i = 0; i < stuck_reads; i++) begin
      logic [ADDR_W-1:0] addr = line_addr(i % 3, 20 + i / 3, 7);
      env.coh.home_map[addr] = blocked.node;
      a0.request(OP_RD_SHARED, addr);
    end
    wait_cycles(cfg.fabric ? 1000 : 300);
    // Cover point: agent 0 has no request credit left and requests waiting
    // to be sent, so its request channels are full
    begin
      int waiting = 0;
      for (int v = 0; v < cfg.vcs_per_class; v++) begin
        waiting += env.port[a0.ports[0]].pend[CLS_REQ * cfg.vcs_per_class + v].size();
      end
      $display("COVER coh_bi_reqfull: %0d requests of agent 0 wait for request credit", waiting);
      if (waiting == 0) csw_log::error("agent 0's request channels are not full when the back-invalidate starts");
    end
    // Miss into the full set: the victim is one of agent 0's lines
    bi_before = env.coh.bi_responses;
    a1.request(OP_RD_SHARED, set_lines[16]);
    if (cfg.fabric) begin
      // In the multistage fabric both homes sit behind one output element,
      // whose input buffers the stuck reads fill, so agent 1's read can
      // only finish once the blocked home takes requests again. Here the
      // back-invalidate's answer must reach the switch meanwhile.
      for (int waited = 0; waited < 3000 && env.coh.bi_responses == bi_before; waited++) begin
        wait_cycles(1);
      end
      if (env.coh.bi_responses == bi_before) begin
        csw_log::error("no BI_RSP reached the switch while agent 0's request channels were full");
      end
    end else begin
      wait_stable(a1, set_lines[16], 3000);
    end
    if (a0.bi_seen == 0) csw_log::error("agent 0 saw no back-invalidate");
    foreach (blocked.ports[i]) feed_port(blocked.ports[i]);
    if (cfg.fabric) wait_stable(a1, set_lines[16], 6000);
    coh_end();
  endtask

  // Copies of eight snoops wait for a port without credit, while snoops of
  // the same slice for other ports complete
  task test_coh_zero_credit();
    logic [ADDR_W-1:0] xs[$];
    logic [ADDR_W-1:0] y = line_addr(0, 22, 3);
    csw_coh_agent      stuck;
    int                seen_before;
    coh_build(2);
    coh_start();
    stuck = agent[1];
    for (int k = 0; k < 8; k++) begin
      xs.push_back(line_addr(0, 24 + k, 3));
      env.coh.home_map[xs[k]] = home[0].node;
      agent[1].request(OP_RD_SHARED, xs[k]);
      agent[2].request(OP_RD_SHARED, xs[k]);
    end
    env.coh.home_map[y] = home[home.size()-1].node;
    agent[3].request(OP_RD_SHARED, y);
    agent[0].request(OP_RD_SHARED, y);
    coh_drain();
    starve_port(stuck.ports[0], 4'b1111, 1'b1);
    seen_before = stuck.snoops_seen;
    foreach (xs[k]) io[0].issue(OP_WR_POSTED, xs[k]);
    wait_cycles(100);
    // Other snoops of the same slice and homes keep going
    for (int i = 0; i < 6; i++) begin
      io[1].issue(OP_WR_POSTED, y);
      if (agent[3].holds(y)) agent[3].request(OP_CLEAN_EVICT, y);
      else if (agent[3].state_of(y) == CL_I) agent[3].request(OP_RD_SHARED, y);
      wait_stable(agent[3], y, 3000);
    end
    wait_cycles(400);
    if (stuck.snoops_seen != seen_before) begin
      csw_log::error("a snoop copy reached the port that has no credit");
    end
    if (env.coh.open_snoops() != xs.size()) begin
      csw_log::error($sformatf("%0d home snoops open while %0d copies wait for credit",
                               env.coh.open_snoops(), xs.size()));
    end
    feed_port(stuck.ports[0]);
    coh_end();
  endtask

  // A multicast snoop whose copy targets a port that holds no snoop credit,
  // while its partner keeps taking and crediting responses. The port's snoop
  // timer fires and the port stalls, the copy is discarded without an
  // answer, and the tracker timeout answers the home for that agent. The
  // other copy, and the traffic of other agents and homes, keep moving.
  localparam int SNOOP_STALL_CRD_TICKS = 4;
  localparam int SNOOP_STALL_TRK_TICKS = 48;
  localparam int SNOOP_CANCEL_TRK_TICKS = 8;
  localparam int SNOOP_CANCEL_CRD_TICKS = 32;

  // The home snoop of a line opened since a cycle closed with RSP_ERR for
  // one agent and no copy to it, and with a copy to another where given
  function void expect_timeout_answer(logic [ADDR_W-1:0] addr, longint since, int silent,
                                      int answered);
    csw_coh_snoop snoop = null;
    foreach (env.coh.snoops[i]) begin
      if (env.coh.snoops[i].hdr.addr == addr && env.coh.snoops[i].cycle >= since) snoop = env.coh.snoops[i];
    end
    if (snoop == null) begin
      csw_log::error($sformatf("no home snoop of line %0h seen", addr));
      return;
    end
    $display("COH snoop stall: snoop of line %0h closed %0d, copies %0h, RSP_FLT %0h, RSP_ERR %0h",
             addr, snoop.closed, snoop.copies, snoop.flt, snoop.err);
    if (!snoop.closed || snoop.copies[silent] || !snoop.err[silent] ||
        (answered >= 0 && !snoop.copies[answered])) begin
      csw_log::error($sformatf("snoop of line %0h: closed %0d, copies %0h, RSP_ERR %0h; expected it closed with RSP_ERR and no copy for agent %0d%s",
                               addr, snoop.closed, snoop.copies, snoop.err, silent,
                               answered >= 0 ? $sformatf(" and a copy to agent %0d", answered) : ""));
    end
  endfunction

  task test_coh_snoop_stall();
    logic [ADDR_W-1:0]   x = line_addr(0, 40, 5);
    logic [ADDR_W-1:0]   y = line_addr(1, 42, 5);
    logic [ADDR_W-1:0]   x2 = line_addr(2, 44, 5);
    bit [MAX_PORTS-1:0]  any_port = '1;
    csw_coh_agent        stuck;
    int                  port;
    int                  stuck_agent;
    int                  waited;
    longint              snoops_before;
    longint              start;
    longint              seen_setup;
    int                  errors_before;
    logic [31:0]         value;
    coh_build(2);
    coh_start();
    stuck = agent[1];
    port = stuck.ports[0];
    stuck_agent = env.coh.agent_of_node(stuck.node);
    env.coh.home_map[x] = home[0].node;
    env.coh.home_map[y] = home[home.size()-1].node;
    env.coh.home_map[x2] = home[home.size()-1].node;
    agent[1].request(OP_RD_SHARED, x);
    agent[1].request(OP_RD_SHARED, x2);
    agent[2].request(OP_RD_SHARED, x);
    agent[3].request(OP_RD_SHARED, y);
    agent[0].request(OP_RD_SHARED, y);
    coh_drain();

    // The partner of agent 1 keeps its snoop credit and both shared pools,
    // and returns the dedicated credit of every other class. Responses to a
    // second node on the port keep that credit coming; the agent ignores
    // them.
    apb_write(env.reg_crd_timeout, SNOOP_STALL_CRD_TICKS);
    apb_write(env.reg_trk_timeout, SNOOP_STALL_TRK_TICKS);
    env.coh.allow_trk_timeout = 1'b1;
    starve_port(port, 4'b0010, 1'b1);
    apb_write(env.reg_err_cap_info, 32'h8000_0000);
    env.model.arm_stall(port);
    stuck.dead = 1'b1;
    snoops_before = env.port[port].rcvd_cls_flits[CLS_SNP];
    feed_start(io[1].ports[0], port + cfg.num_ports, '{OP_RSP_S});

    // A posted write to x: the home's snoop is copied to agents 1 and 2
    start = env.cycle;
    io[0].issue(OP_WR_POSTED, x);
    waited = 0;
    do begin
      feed_step();
      apb_read(env.reg_crd_stalled, value);
      waited += 4;
    end while (!value[port] && waited < 2000);
    seen_setup = read_setup;
    feed_stop();
    if (!value[port]) begin
      csw_log::error($sformatf("CRD_STALLED bit %0d not set %0d cycles after a snoop copy for it found no snoop credit; %0d response flits left on it meanwhile",
                               port, env.cycle - start, env.port[port].rcvd_cls_flits[CLS_RSP]));
      return;
    end
    if (value != (32'h1 << port)) begin
      csw_log::error($sformatf("CRD_STALLED %08h, expected only bit %0d", value, port));
    end
    $display("COH snoop stall: CRD_STALLED bit %0d read set with setup in cycle %0d, %0d cycles after the posted write",
             port, seen_setup, env.cycle - start);
    expect_stall_capture(port, CLS_SNP, "snoop copy without snoop credit", seen_setup);
    env.model.log_stall(port, CLS_SNP, env.cycle);

    // A later snoop that needs agent 1 ends the same way
    io[1].issue(OP_WR_POSTED, x2);

    // Other snoops of the same slice and other homes keep going
    for (int i = 0; i < 6; i++) begin
      io[1].issue(OP_WR_POSTED, y);
      if (agent[3].holds(y)) agent[3].request(OP_CLEAN_EVICT, y);
      else if (agent[3].state_of(y) == CL_I) agent[3].request(OP_RD_SHARED, y);
      wait_stable(agent[3], y, 3000);
    end

    // Each entry times out and answers its home for agent 1 alone
    waited = 0;
    while (env.coh.trk_errors < 2 && waited < SNOOP_STALL_TRK_TICKS * TICK_CYCLES + 2000) begin
      wait_cycles(10);
      waited += 10;
    end
    if (env.coh.trk_errors < 2) begin
      csw_log::error($sformatf("%0d RSP_ERR for the two discarded copies %0d cycles after the first posted write",
                               env.coh.trk_errors, env.cycle - start));
      return;
    end
    repeat (2) env.model.log_error(ERR_TRK_TIMEOUT, 0, 1'b1, 1'b0, 1'b0, 1'b0, '0, env.cycle, any_port);
    wait_cycles(100);
    expect_timeout_answer(x, start, stuck_agent, env.coh.agent_of_node(agent[2].node));
    expect_timeout_answer(x2, start, stuck_agent, -1);
    if (env.port[port].rcvd_cls_flits[CLS_SNP] != snoops_before) begin
      csw_log::error("a snoop left on the port without snoop credit");
    end
    apb_expect(env.reg_crd_stalled, 32'h1 << port, 32'hFFFF_FFFF, "CRD_STALLED before the link retrains");

    // The partner retrains its link, which ends the stall, and agent 1
    // answers the next snoop of x
    feed_port(port);
    env.port[port].partner_down_left = 12;
    wait_cycles(3);
    env.model.disarm_stall(port);
    stuck.dead = 1'b0;
    wait_cycles(40);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the link retrained");
    io[0].issue(OP_WR_POSTED, x);
    io[1].issue(OP_WR_POSTED, x2);
    wait_line(stuck, x, CL_I, 3000);
    wait_line(stuck, x2, CL_I, 3000);
    coh_drain();

    // The other order: with the tracker timeout the shorter, the entry
    // cancels the waiting copy first, the snoop class has nothing left to
    // wait for, and the port does not stall
    stuck.request(OP_RD_SHARED, x);
    wait_stable(stuck, x);
    apb_write(env.reg_trk_timeout, SNOOP_CANCEL_TRK_TICKS);
    apb_write(env.reg_crd_timeout, SNOOP_CANCEL_CRD_TICKS);
    starve_port(port, 4'b0010, 1'b1);
    stuck.dead = 1'b1;
    snoops_before = env.port[port].rcvd_cls_flits[CLS_SNP];
    errors_before = env.coh.trk_errors;
    start = env.cycle;
    io[0].issue(OP_WR_POSTED, x);
    waited = 0;
    while (env.coh.trk_errors == errors_before && waited < SNOOP_CANCEL_CRD_TICKS * TICK_CYCLES) begin
      wait_cycles(10);
      waited += 10;
    end
    if (env.coh.trk_errors == errors_before) begin
      csw_log::error($sformatf("no RSP_ERR %0d cycles after a snoop copy waited for a port without snoop credit, tracker timeout %0d ticks",
                               env.cycle - start, SNOOP_CANCEL_TRK_TICKS));
    end else begin
      env.model.log_error(ERR_TRK_TIMEOUT, 0, 1'b1, 1'b0, 1'b0, 1'b0, '0, env.cycle, any_port);
    end
    $display("COH snoop stall: tracker timeout answered the home %0d cycles after the posted write",
             env.cycle - start);
    wait_cycles((SNOOP_CANCEL_CRD_TICKS + 2) * TICK_CYCLES);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the tracker timeout cancelled the copy");
    if (env.port[port].rcvd_cls_flits[CLS_SNP] != snoops_before) begin
      csw_log::error("a cancelled snoop copy left on the port");
    end
    feed_port(port);
    stuck.dead = 1'b0;
    apb_write(env.reg_trk_timeout, 32'h1000);
    coh_end();
  endtask

  // Short tracker timeout: a caching agent that returns no credit, and a
  // home that never answers
  task test_coh_timeout();
    logic [ADDR_W-1:0] x = line_addr(0, 31, 4);
    logic [ADDR_W-1:0] z = line_addr(2, 32, 4);
    logic [31:0]       value;
    csw_coh_agent      deaf;
    coh_build(2);
    coh_start();
    deaf = agent[1];
    env.coh.home_map[x] = home[0].node;
    env.coh.home_map[z] = home[home.size()-1].node;
    apb_write(env.reg_trk_timeout, 32'h8);
    env.coh.allow_trk_timeout = 1'b1;
    env.coh.mode_known = 1'b0;
    deaf.request(OP_RD_SHARED, x);
    agent[2].request(OP_RD_SHARED, x);
    coh_drain();

    // The agent stops taking flits: its copy is cancelled and answered
    starve_port(deaf.ports[0], 4'b1111, 1'b1);
    deaf.dead = 1'b1;
    io[0].issue(OP_WR_POSTED, x);
    wait_cycles(600);
    if (env.coh.trk_errors == 0) csw_log::error("no RSP_ERR after the tracker timeout");

    // A home that never answers: the read is answered by the switch
    home[home.size()-1].dead = 1'b1;
    agent[0].request(OP_RD_SHARED, z);
    wait_cycles(600);
    if (agent[0].errors_seen == 0) csw_log::error("read to a silent home got no DATA_ERR");
    apb_read(env.reg_err_status, value);
    if (!value[ERR_TRK_TIMEOUT]) csw_log::error("ERR_STATUS shows no tracker timeout");

    // The expired read stays in the tracker, so the silent home's line is
    // left alone from here on; the counts of timeouts are not predicted
    feed_port(deaf.ports[0]);
    deaf.dead = 1'b0;
    coh_drain();
    apb_write(env.reg_trk_timeout, 32'h1000);
    clear_errors();
    env.model.err_status = '0;
    foreach (env.model.err_count[t]) env.model.err_count[t] = 0;
    env.model.clear_capture();
    home[home.size()-1].dead = 1'b0;
    coh_end();
  endtask

  // Single and double errors in a filter row under traffic, broadcast mode
  // and the exit procedure
  task test_coh_ecc();
    logic [ADDR_W-1:0] x = line_addr(1, 77, 5);
    bit [MAX_PORTS-1:0] any_port = '1;
    coh_build(4);
    coh_start();
    agent[0].request(OP_RD_SHARED, x);
    coh_drain();
    agent[1].request(OP_RD_SHARED, x);
    coh_drain();

    // One bit in every way: corrected and counted, traffic unchanged
    csw_sf_inject::flip(cfg, 1, 77, 1);
    wait_cycles(2);
    io[0].issue(OP_RD_CUR, x);
    coh_drain();
    env.model.log_error(ERR_SF_CORR, 0, 1'b1, 1'b0, 1'b0, 1'b0, '0, env.cycle, any_port);
    apb_expect(env.reg_err_count[ERR_SF_CORR], 1, 32'hFFFF, "ERR_COUNT of correctable errors");

    // Two bits in every way: the sharers are lost and the filter goes to
    // broadcast mode; the agents holding the line must still be snooped
    csw_sf_inject::flip(cfg, 1, 77, 2);
    wait_cycles(2);
    env.coh.mode_known = 1'b0;
    env.coh.bcast = 1'b1;
    io[0].issue(OP_WR_POSTED, x);
    coh_drain();
    env.model.log_error(ERR_SF_UNCORR, 0, 1'b1, 1'b0, 1'b0, 1'b0, '0, env.cycle, any_port);
    if (agent[0].holds(x) || agent[1].holds(x)) begin
      csw_log::error("an agent kept its line through a posted write after an uncorrectable error");
    end
    apb_expect(env.reg_sf_status, 32'h7, 32'h7, "SF_STATUS after an uncorrectable error");
    apb_expect(env.reg_err_count[ERR_SF_UNCORR], 1, 32'hFFFF, "ERR_COUNT of uncorrectable errors");

    // Traffic in broadcast mode, then the exit procedure
    devices_on(1'b1);
    wait_cycles(1500);
    devices_on(1'b0);
    coh_drain();
    foreach (agent[i]) agent[i].flush();
    coh_drain();
    env.coh.mode_known = 1'b1;
    apb_write(env.reg_sf_ctrl, 32'h0);
    apb_expect(env.reg_sf_status, 32'h1, 32'h7, "SF_STATUS after leaving broadcast mode");
    devices_on(1'b1);
    wait_cycles(1500);
    coh_end();
  endtask

  // Block reset in mid coherent traffic, and accesses in the first cycles
  task test_coh_reset();
    longint     rise;
    csw_apb_req early;
    coh_build(6);
    coh_start();
    set_stalls(10, 4);
    devices_on(1'b1);
    wait_cycles(1500);
    // Agents are reset with the switch, so they stop issuing until it is
    // set up again
    devices_on(1'b0);
    rise = env.start_reset(4);
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b1;
    while (env.cycle < rise - 1) @(posedge vif.clk);
    early = env.apb.push(1'b0, env.reg_sf_status, '0);
    early.start_at = rise;
    while (!early.done) @(posedge vif.clk);
    if (early.rdata[1] !== 1'b1) begin
      csw_log::error($sformatf("SF_STATUS %08h in the first cycles after reset, broadcast expected",
                               early.rdata));
    end
    for (int p = 0; p < cfg.num_ports; p++) begin
      for (int v = 0; v < MAX_VCS; v++) env.port[p].pend[v].delete();
      env.port[p].hold = 1'b0;
    end
    wait_links_up();
    check_errors();
    apb_expect(env.reg_sf_ctrl, 32'h1, 32'h3, "SF_CTRL after reset");
    program_routes();
    program_agents();
    wait_init_done();
    apb_write(env.reg_sf_ctrl, 32'h0);
    devices_on(1'b1);
    wait_cycles(1500);
    coh_end();
  endtask

  // Agent table, filter control and status through the C header
  task test_coh_regs();
    logic [31:0] value;
    int          unmapped[$];
    wait_links_up();
    if (!cfg.filter_present) begin
      csw_log::error("this build has no snoop filter");
      return;
    end
    apb_expect(env.reg_sf_ctrl, 32'h1, 32'h3, "SF_CTRL reset");
    apb_expect(env.reg_sf_status, 32'h2, 32'hE, "SF_STATUS reset");
    // Leaving broadcast mode before the sweep is done is ignored
    apb_read(env.reg_sf_status, value);
    if (!value[0]) begin
      apb_write(env.reg_sf_ctrl, 32'h0);
      apb_expect(env.reg_sf_ctrl, 32'h1, 32'h1, "SF_CTRL.broadcast after an early write");
    end
    for (int a = 0; a < cfg.num_agents; a++) apb_expect(env.reg_agent[a], 0, '1, "AGENT reset");
    for (int a = 0; a < cfg.num_agents; a++) begin
      logic [31:0] pattern = env.rng.next();
      apb_write(env.reg_agent[a], pattern);
      apb_expect(env.reg_agent[a], pattern, 32'h8000_1F3F, "AGENT");
    end
    for (int a = 0; a < cfg.num_agents; a++) apb_write(env.reg_agent[a], 32'h0);
    // Agent words beyond the build and the rest of the filter range
    if (cfg.num_agents < MAX_AGENTS) unmapped.push_back(env.reg_agent[cfg.num_agents]);
    unmapped.push_back(env.reg_sf_status + 4);
    unmapped.push_back(env.reg_sf_ctrl + 'h3C);
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], value, 1'b1);
      apb_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    wait_init_done();
    apb_write(env.reg_sf_ctrl, 32'h0);
    apb_expect(env.reg_sf_ctrl, 32'h0, 32'h3, "SF_CTRL after leaving broadcast mode");
    apb_expect(env.reg_sf_status, 32'h1, 32'h3, "SF_STATUS in filter mode");
    apb_write(env.reg_sf_ctrl, 32'h1);
    apb_expect(env.reg_sf_status, 32'h3, 32'h3, "SF_STATUS after entering broadcast mode");
    // A new sweep enters broadcast mode and clears init_done until it is over
    apb_write(env.reg_sf_ctrl, 32'h0);
    apb_write(env.reg_sf_ctrl, 32'h2);
    apb_expect(env.reg_sf_ctrl, 32'h1, 32'h3, "SF_CTRL after an init write");
    wait_init_done();
    apb_expect(env.reg_sf_status, 32'h3, 32'hF, "SF_STATUS after a second sweep");
    plan_identity_routes();
    program_routes();
    end_checks();
  endtask

  // Filter pipeline passes per bank per cycle on a conflict-free stream of
  // caching reads, each with its whole flow. A read with no sharer passes the
  // pipeline three times (its Lookup, the home's Snoop and its Complete), so
  // the figure is three times the released reads. A home takes a message one
  // credit round trip (40 cycles, the round trip the ingress buffer is sized
  // for) after it left the switch and answers at once, so a read keeps its
  // tracker entry for four link crossings and four passes through the
  // switch. The specification gives no memory latency, so none is added.
  // The reads are counted as they arrive at the homes, over a window that
  // starts once the trackers have filled. Readers are two fifths of the
  // ports, because each read brings three flits into a home and two out to
  // its reader.
  //
  // With home_snoops on, a burst of Lookups alone comes first. The homes
  // hold its reads, so each line (with no sharer) gets its Lookup and no
  // snoop or Complete. A slice opens at most 128 REQ entries, so the burst
  // is 120 reads a slice, and its rate is taken from the first to the last
  // read at the homes.
  //
  // With home_snoops off the homes complete each read without a snoop, which
  // the protocol asks of a home but no line of this stream needs, since no
  // agent holds any of them. A read then passes the pipeline twice, as a
  // Lookup that misses into a free way and as its Complete, so the stream is
  // as close to Lookups alone as the tracker allows. Each read brings one
  // flit into a home and two out of it, so half the ports are readers.
  task test_coh_perf_rate(bit home_snoops = 1'b1, bit one_sub = 1'b0);
    int     latency = 40;
    int     stream;
    int     sets = sets_per_bank();
    real    rate;
    real    lookups;
    int     homes_list[$];
    string  what;
    string  counts;
    string  lookup_counts;
    if (!cfg.filter_present) begin
      csw_log::error("this build has no snoop filter");
      return;
    end
    void'($value$plusargs("home_latency=%d", latency));

    // Two readers per slice, homes on every other port
    plan_identity_routes();
    for (int p = PERF_READERS * NUM_SLICES; p < cfg.num_ports; p++) begin
      int ports[$] = '{p};
      csw_coh_home h = new(env, $sformatf("home%0d", p), p, ports);
      h.latency = latency;
      h.no_snoop = !home_snoops;
      env.add_device(h);
      env.coh.homes.push_back(h);
      home.push_back(h);
      homes_list.push_back(p);
    end
    for (int p = 0; p < PERF_READERS * NUM_SLICES; p++) begin
      int ports[$] = '{p};
      csw_coh_agent a = new(env, $sformatf("agent%0d", p), p, ports, homes_list);
      a.max_outstanding = 1 << 20;
      env.add_device(a);
      env.coh.agents.push_back(a);
      agent.push_back(a);
    end
    coh_start();
    set_sinks(0, 0);
    what = one_sub ? "all sets of a slice in one sub-bank" : "sets alternating sub-banks";

    // Lookups alone, held at their homes so that no snoop or Complete follows
    if (home_snoops) begin
      foreach (home[h]) home[h].hold_requests = 1'b1;
      stream_reads(LOOKUP_BURST, 6, one_sub, homes_list);
      while (total_arrived() < NUM_SLICES * LOOKUP_BURST && env.cycle < 100000) wait_cycles(1);
      csw_sf_passes::enabled = 1'b0;
      measure_passes(8, 8, 1'b1, lookups, counts);
      coh_perf_row($sformatf("Filter Lookups per bank per cycle, a burst of %0d Lookups a slice from two ports, %s, reads held at their homes",
                             LOOKUP_BURST, what),
                   $sformatf("%0.2f (%s)", lookups, counts), one_sub ? "none (not conflict-free)" : "1");
      if (!one_sub && lookups < 0.995) begin
        csw_log::error($sformatf("Lookup rate %0.2f per bank per cycle on a conflict-free burst, target 1", lookups));
      end
      foreach (home[h]) home[h].release_all();
      drain(20000);
    end

    // Whole read flows
    stream = one_sub ? sets / 2 : sets;
    if (stream > PERF_STREAM) stream = PERF_STREAM;
    stream_reads(stream, 4, one_sub, homes_list);
    drain(20000);
    csw_sf_passes::enabled = 1'b0;
    measure_passes(PERF_WARM, PERF_TAIL, 1'b0, rate, counts);
    measure_passes(PERF_WARM, PERF_TAIL, 1'b1, lookups, lookup_counts);
    coh_perf_row($sformatf("Filter pipeline passes per bank per cycle, %0d caching reads a slice, %s, %s, %0d-cycle home round trip",
                           stream, what, home_snoops ? "with the home's snoop" : "no sharer and no home snoop", latency),
                 $sformatf("%0.2f (%s; %0.2f Lookups per bank per cycle, %0d passes each)", rate, counts,
                           lookups, home_snoops ? READ_PASSES : LOOKUP_PASSES),
                 one_sub ? "none (not conflict-free)" : "1");
    if (!one_sub && rate < 0.995) begin
      csw_log::error($sformatf("filter rate %0.2f pipeline passes per bank per cycle, target 1", rate));
    end
    coh_end();
  endtask

  // Reads of slice s in set order, so consecutive Lookups of a slice
  // alternate sub-banks (or, with one_sub, stay on the even sets). One port
  // offers fewer than one read per cycle while its reads are held for their
  // slices, so two agents share the reads of each slice, one the even and
  // one the odd Lookups. The pass probes record from the first of them.
  task stream_reads(int count, int tag, bit one_sub, int homes_list[$]);
    csw_sf_passes::clear();
    csw_sf_passes::enabled = 1'b1;
    for (int i = 0; i < count; i++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        logic [ADDR_W-1:0] addr = line_addr(s, one_sub ? 2 * i : i, tag);
        env.coh.home_map[addr] = homes_list[(i * NUM_SLICES + s) % homes_list.size()];
        agent[s + NUM_SLICES * (i % PERF_READERS)].request(OP_RD_SHARED, addr);
      end
    end
  endtask

  function int total_arrived();
    int count = 0;
    foreach (home[h]) count += home[h].reads_arrived;
    return count;
  endfunction

  // Passes per bank per cycle from the probes, over a window per bank that
  // opens warm cycles after its first recorded pass and closes tail cycles
  // before its last, counting only the passes (or Lookups) that started in
  // it. Cycles in which an operation waited at the core's inputs and none
  // was taken are shown.
  task measure_passes(int warm, int tail, bit lookups_only, output real rate, output string counts);
    longint cycles = 0;
    longint count = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      longint first;
      longint last;
      longint open_at;
      longint close_at;
      int     in_window = 0;
      int     idle = 0;
      if (csw_sf_passes::start_q[s].size() == 0) begin
        csw_log::error($sformatf("the pass probe of slice %0d recorded nothing", s));
        continue;
      end
      first = csw_sf_passes::start_q[s][0];
      last = csw_sf_passes::start_q[s][$];
      open_at = first + warm;
      close_at = last - tail;
      if (close_at - open_at < 32) begin
        csw_log::error($sformatf("slice %0d: passes from cycle %0d to %0d leave no window", s, first, last));
        continue;
      end
      for (int i = 0; i < csw_sf_passes::start_q[s].size(); i++) begin
        longint at = csw_sf_passes::start_q[s][i];
        if (at < open_at || at >= close_at) continue;
        if (lookups_only && csw_sf_passes::kind_q[s][i] != PASS_LOOKUP) continue;
        in_window++;
      end
      for (int i = 0; i < csw_sf_passes::idle_q[s].size(); i++) begin
        if (csw_sf_passes::idle_q[s][i] >= open_at && csw_sf_passes::idle_q[s][i] < close_at) idle++;
      end
      $display("COH filter rate, slice %0d: %0d %s from cycle %0d to %0d, window %0d to %0d, %0d in it, %0d cycles with an operation waiting and none taken",
               s, csw_sf_passes::start_q[s].size(), "operations taken", first, last, open_at, close_at,
               in_window, idle);
      cycles += close_at - open_at;
      count += in_window;
    end
    if (csw_sf_passes::more_than_one != 0) begin
      csw_log::error($sformatf("a slice core took more than one operation in a cycle %0d times",
                               csw_sf_passes::more_than_one));
    end
    rate = (cycles == 0) ? 0.0 : real'(count) / real'(cycles);
    counts = $sformatf("%0d in %0d bank cycles", count, cycles);
  endtask

  // SF_CTRL.init while rows of a run of Lookups may still wait in a write
  // buffer: ten Lookups of one agent to the even sets 0 to 18 of one slice,
  // each a miss into a free way, and the init write a few cycles later, at
  // a different distance in each round. The agent is then held in reset (it
  // drops its lines without a message), and after init_done the filter mode
  // comes back. A line whose Lookup the slice took before the write must not
  // come back valid, so the I/O reads of the ten lines may copy their snoop
  // to the agent only for lines looked up after the sweep.
  task test_coh_init_buffered();
    int           delays[$] = '{0, 4, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 18, 20};
    int           slice = 1;
    int           sweep_cycles = cfg.sf_entries / 128;
    int           rounds_hit = 0;
    csw_coh_agent a0;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    csw_sf_passes::enabled = 1'b1;
    foreach (delays[r]) begin
      logic [ADDR_W-1:0] lines[$];
      bit                before_sweep[logic [ADDR_W-1:0]];
      csw_msg            first;
      longint            probe_at;
      int                early = 0;
      int                snoops;
      string             taken = "";
      if (csw_log::errors != 0) break;
      csw_sf_passes::clear();
      for (int k = 0; k < 10; k++) lines.push_back(line_addr(slice, 2 * k, 30 + r));
      foreach (lines[k]) begin
        a0.request(OP_RD_SHARED, lines[k]);
        if (k == 0) first = a0.last_request;
      end
      while (first.hdr_cycle < 0) wait_cycles(1);
      wait_cycles(delays[r]);
      apb_write(env.reg_sf_ctrl, 32'h3);
      probe_at = csw_sf_passes::now;
      coh_drain();
      foreach (lines[k]) begin
        if (!a0.holds(lines[k])) csw_log::error($sformatf("agent 0 does not hold line %0h it read", lines[k]));
      end

      // A Lookup not taken by the write waits out the whole sweep
      for (int i = 0; i < csw_sf_passes::start_q[slice].size(); i++) begin
        if (csw_sf_passes::kind_q[slice][i] != PASS_LOOKUP) continue;
        if (csw_sf_passes::start_q[slice][i] < probe_at + sweep_cycles / 2) begin
          before_sweep[csw_sf_passes::addr_q[slice][i]] = 1'b1;
          early++;
          taken = {taken, $sformatf(" %0d", csw_sf_passes::start_q[slice][i] - probe_at)};
        end
      end
      if (early > 0) rounds_hit++;

      // Procedure: the agent held in reset, the sweep done, filter mode.
      // Lines looked up before the write can have no bit for the agent.
      a0.forget();
      env.coh.after_agent_reset(env.cycle);
      foreach (lines[k]) if (before_sweep.exists(lines[k])) env.coh.may_clear(lines[k], a0.node, env.cycle);
      wait_init_done();
      apb_write(env.reg_sf_ctrl, 32'h0);
      apb_expect(env.reg_sf_status, 32'h1, 32'h3, "SF_STATUS after the sweep and the exit");
      wait_cycles(40);

      snoops = a0.snoops_seen;
      foreach (lines[k]) io[k % io.size()].issue(OP_RD_CUR, lines[k]);
      coh_drain();
      $display("COH init buffered round %0d: init written %0d cycles after the first read's header, %0d of 10 Lookups taken before the sweep (cycles from the end of the write:%s), %0d snoop copies to agent 0",
               r, delays[r], early, taken, a0.snoops_seen - snoops);
      if (a0.snoops_seen - snoops > 10 - early) begin
        csw_log::error($sformatf("agent 0 got %0d snoop copies, but only %0d of its lines were looked up after the sweep (round %0d)",
                                 a0.snoops_seen - snoops, 10 - early, r));
      end
    end
    csw_sf_passes::enabled = 1'b0;
    if (rounds_hit == 0) csw_log::error("no round had a Lookup taken before the init write");
    coh_end();
  endtask

  // Zero-load latency of single-flit caching reads, each held at its ingress
  // until its slice releases it, beside non-caching reads that no slice
  // holds, from rx to the home's tx
  task test_coh_perf_latency();
    int worst = 0;
    int best = 1000;
    int plain_worst = 0;
    int plain_best = 1000;
    // The requirements' latency target of the coherent build
    string target = (cfg.fabric == 0 && cfg.num_ports == 16) ? "at most 6" : "none set";
    coh_build(2);
    coh_start();
    set_sinks(0, 0);
    for (int i = 0; i < 16; i++) begin
      csw_coh_agent      a = agent[i % agent.size()];
      logic [ADDR_W-1:0] addr = line_addr(i % NUM_SLICES, 100 + i, 11);
      int                took;
      a.request((i % 2) ? OP_RD_OWN : OP_RD_SHARED, addr);
      coh_drain();
      took = read_latency(a.last_request);
      worst = (took > worst) ? took : worst;
      best = (took < best) ? took : best;
    end
    for (int i = 0; i < 8; i++) begin
      csw_coh_io         d = io[i % io.size()];
      logic [ADDR_W-1:0] addr = line_addr(i % NUM_SLICES, 120 + i, 11);
      int                took;
      d.issue(OP_RD_CUR, addr);
      coh_drain();
      took = read_latency(d.last_issue);
      plain_worst = (took > plain_worst) ? took : plain_worst;
      plain_best = (took < plain_best) ? took : plain_best;
    end
    coh_perf_row("Zero-load latency, single-flit caching read through its slice, rx to home tx",
             $sformatf("%0d cycles (min %0d), non-caching read %0d cycles (min %0d)", worst, best,
                       plain_worst, plain_best), target);
    coh_end();
  endtask

  // One row of the measured results, as make dv-perf prints it
  function void coh_perf_row(string figure, string result, string target);
    string build;
    if (!$value$plusargs("build=%s", build)) build = cfg.name;
    $display("PERF | %s | %s | %s | %s | `make dv-perf` |", figure, build, result, target);
  endfunction

  function int read_latency(csw_msg m);
    if (m == null || m.grp == null || !m.grp.done || m.grp.lost || m.hdr_cycle < 0) begin
      csw_log::error("a read of the latency test was not delivered to its home");
      return 0;
    end
    return int'(m.grp.deliver_cycle - m.hdr_cycle);
  endfunction

  // Directed cases of the protocol models
  // An I/O write's snoop must not pass read data on the reader's link
  task test_coh_snoop_overtakes_read_data();
    logic [ADDR_W-1:0] l0 = line_addr(0, 41, 5);
    csw_coh_agent      a0;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    starve_port(a0.ports[0], 4'b1000, 1'b1);
    a0.request(OP_RD_SHARED, l0);
    wait_cycles(300);
    io[0].issue(OP_WR_POSTED, l0);
    wait_cycles(300);
    if (a0.snoops_seen != 0 || a0.installs != 0) begin
      csw_log::error("a snoop copy or the data reached agent 0 while it returned no data credit");
    end
    feed_port(a0.ports[0]);
    coh_drain();
    if (a0.state_of(l0) != CL_I) csw_log::error($sformatf("agent 0 holds line %0h after the write", l0));
    a0.request(OP_RD_SHARED, l0);
    coh_end();
  endtask

  // Complete at tx: a back-invalidate must not pass read data
  task test_coh_complete_before_tx();
    csw_coh_agent a0;
    csw_coh_agent a1;
    csw_coh_agent a2;
    logic [ADDR_W-1:0] l0 = line_addr(1, 43, 100);
    coh_build(2);
    coh_start();
    a0 = agent[0];
    a1 = agent[1];
    a2 = agent[2];
    starve_port(a0.ports[0], 4'b1000, 1'b1);
    a0.request(OP_RD_SHARED, l0);
    wait_cycles(300);
    for (int t = 0; t < 15; t++) begin
      a2.request(OP_RD_SHARED, line_addr(1, 43, 101 + t));
      wait_stable(a2, line_addr(1, 43, 101 + t));
    end
    a1.request(OP_RD_SHARED, line_addr(1, 43, 116));
    wait_cycles(400);
    if (a0.bi_seen != 0) csw_log::error("a back-invalidate reached agent 0 before its read data");
    feed_port(a0.ports[0]);
    coh_drain();
    io[0].issue(OP_RD_CUR, l0);
    coh_end();
  endtask

  // Keep mask: a late Count of RSP_I must not clear the bit of a reader
  task test_coh_count_after_release();
    logic [ADDR_W-1:0] l0 = line_addr(2, 45, 6);
    csw_coh_agent      a0;
    csw_coh_home       h;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    env.coh.home_map[l0] = home[0].node;
    h = home[0];
    h.hold_requests = 1'b1;
    a0.request(OP_RD_SHARED, l0);
    wait_held(h, 1);
    io[0].issue(OP_RD_CUR, l0);
    wait_held(h, 2);
    void'(h.release_held(l0, io[0].node));
    void'(h.release_held(l0, a0.node));
    h.hold_requests = 1'b0;
    coh_drain();
    if (!a0.holds(l0)) csw_log::error("agent 0 does not hold the line it read");
    io[0].issue(OP_WR_POSTED, l0);
    coh_drain();
    if (a0.holds(l0)) csw_log::error("agent 0 kept its line through the I/O write");
    coh_end();
  endtask

  // A read may not be released while the slice waits for the reader's answer
  task test_coh_lookup_before_own_count();
    logic [ADDR_W-1:0] l0 = line_addr(3, 47, 7);
    csw_coh_agent      a0;
    csw_coh_home       h;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    env.coh.home_map[l0] = home[0].node;
    h = home[0];
    a0.request(OP_RD_SHARED, l0);
    coh_drain();
    // The eviction's CMP waits at the home while the I/O read is snooped,
    // and the copy to agent 0 waits for snoop credit
    h.evict_delay = 200;
    starve_port(a0.ports[0], 4'b0010, 1'b1);
    a0.request(a0.state_of(l0) == CL_M ? OP_WRITE_BACK : OP_CLEAN_EVICT, l0);
    wait_cycles(20);
    io[0].issue(OP_RD_CUR, l0);
    wait_line(a0, l0, CL_I, 1000);
    h.evict_delay = 0;
    a0.request(OP_RD_SHARED, l0);
    wait_cycles(200);
    feed_port(a0.ports[0]);
    coh_drain();
    if (!a0.holds(l0)) csw_log::error("agent 0 does not hold the line it read again");
    io[0].issue(OP_WR_POSTED, l0);
    coh_end();
  endtask

  // Two reads of one port into one set with one way free must both complete
  task test_coh_link_at_arrival_deadlock();
    csw_coh_agent a1;
    csw_coh_agent a2;
    coh_build(2);
    coh_start();
    a1 = agent[1];
    a2 = agent[2];
    // Agent 2's fifteen reads of the set keep their ways locked
    starve_port(a2.ports[0], 4'b1000, 1'b1);
    a2.max_outstanding = 32;
    for (int t = 0; t < 15; t++) a2.request(OP_RD_SHARED, line_addr(2, 49, 200 + t));
    wait_cycles(400);
    a1.request(OP_RD_SHARED, line_addr(2, 49, 215));
    a1.request(OP_RD_SHARED, line_addr(2, 49, 216));
    wait_cycles(1500);
    if (a1.outstanding != 0) csw_log::error($sformatf("agent 1 has %0d reads open", a1.outstanding));
    feed_port(a2.ports[0]);
    coh_end();
  endtask

  // A stale BI_RSP of a timed-out BI must not count for a later BI
  task test_coh_bi_generation_alias();
    csw_coh_agent a0;
    csw_coh_agent a1;
    csw_coh_agent a2;
    logic [ADDR_W-1:0] l0 = line_addr(3, 51, 300);
    coh_build(2);
    coh_start();
    a0 = agent[0];
    a1 = agent[1];
    a2 = agent[2];
    apb_write(env.reg_trk_timeout, 32'h10);
    env.coh.allow_trk_timeout = 1'b1;
    env.coh.mode_known = 1'b0;
    a0.request(OP_RD_SHARED, l0);
    coh_drain();
    a1.request(OP_RD_SHARED, l0);
    coh_drain();
    for (int t = 1; t < 16; t++) begin
      a2.request(OP_RD_SHARED, line_addr(3, 51, 300 + t));
      coh_drain();
    end
    apb_write(env.reg_trk_timeout, 32'h10);
    // Agent 1 answers its BI_SNP long after the entry timed out
    a1.answer_delay = 1200;
    a2.request(OP_RD_SHARED, line_addr(3, 51, 316));
    wait_cycles(800);
    apb_expect(env.reg_sf_status, 32'h0A, 32'h0A, "SF_STATUS after a BI timeout");
    a1.answer_delay = 0;
    coh_drain();
    // Further evictions of the set complete on their own answers
    for (int t = 0; t < 20; t++) begin
      a2.request(OP_RD_SHARED, line_addr(3, 51, 320 + t));
      coh_drain();
    end
    apb_write(env.reg_trk_timeout, 32'h1000);
    clear_errors();
    env.model.err_status = '0;
    foreach (env.model.err_count[t]) env.model.err_count[t] = 0;
    env.model.clear_capture();
    coh_end();
  endtask

  // A late snoop answer must not count for the next use of its entry.
  // Agent 1 holds its answer to the copy of agent 0's read of L0 past the
  // tracker timeout, so the home gets RSP_ERR for it and completes the read
  // with DATA_ERR. Agent 0 then reads L0 again until a copy to agent 1 comes
  // from the same entry index, under a new generation. The held answer is
  // sent then and must be dropped: the home must not see it, and the read
  // must wait for agent 1's answer to its own copy.
  task test_coh_late_answer_alias();
    localparam int ROUNDS = 400;
    logic [ADDR_W-1:0] l0 = line_addr(0, 55, 500);
    logic [31:0]       value;
    csw_coh_agent      a0;
    csw_coh_agent      a1;
    csw_msg            late;
    csw_msg            fresh;
    int                late_port;
    int                errors_before;
    bit                aliased = 1'b0;

    coh_build(2);
    coh_start(1'b0);
    a0 = agent[0];
    a1 = agent[1];
    env.coh.allow_trk_timeout = 1'b1;
    apb_write(env.reg_trk_timeout, 32'h10);

    // Agent 1's answer to the first copy is kept back
    a1.answer_delay = 1_000_000;
    a0.request(OP_RD_SHARED, l0);
    wait_answer(a1);
    if (a1.late_q.size() == 0) return;
    late = a1.late_q.pop_front();
    late_port = a1.late_port.pop_front();
    void'(a1.late_at.pop_front());
    if (late.hdr.opcode != OP_RSP_I) csw_log::error($sformatf("agent 1 answered %s", hdr_str(late.hdr)));

    // Timeout: RSP_ERR for agent 1, and the home completes with DATA_ERR
    wait_stable(a0, l0, 2000);
    if (a0.errors_seen != 1) csw_log::error("agent 0's read did not end in an error completion after the tracker timeout");
    if (env.coh.trk_errors != 1) csw_log::error($sformatf("%0d tracker timeout answers, expected one RSP_ERR", env.coh.trk_errors));
    apb_read(env.reg_err_status, value);
    if (!value[ERR_TRK_TIMEOUT]) csw_log::error("ERR_STATUS shows no tracker timeout");
    wait_cycles(100);
    apb_write(env.reg_trk_timeout, 32'h1000);

    // Reads of L0 until one is copied to agent 1 from the held answer's entry
    for (int r = 0; r < ROUNDS && !aliased && csw_log::errors == 0; r++) begin
      if (a0.holds(l0)) begin
        a0.request(a0.state_of(l0) == CL_M ? OP_WRITE_BACK : OP_CLEAN_EVICT, l0);
        wait_stable(a0, l0);
      end
      a0.request(OP_RD_SHARED, l0);
      wait_answer(a1);
      if (a1.late_q.size() == 0) break;
      fresh = a1.late_q[0];
      if (fresh.hdr.agent_mask[7:0] != late.hdr.agent_mask[7:0]) begin
        a1.late_at[0] = env.cycle;
        wait_stable(a0, l0);
        continue;
      end
      aliased = 1'b1;
      $display("COH round %0d: entry %0d in use again, generation %0h after %0h", r,
               late.hdr.agent_mask[7:0], fresh.hdr.agent_mask[31:8], late.hdr.agent_mask[31:8]);
      if (fresh.hdr.agent_mask[31:8] == late.hdr.agent_mask[31:8]) begin
        csw_log::error("a copy from a reused entry carries the generation of its earlier use");
      end

      // The stale answer comes while the entry waits for agent 1
      errors_before = a0.errors_seen;
      a1.send(late, late_port);
      wait_cycles(300);
      if (late.grp != null && late.grp.done) begin
        csw_log::error($sformatf("the late answer was forwarded on port %0d", late.grp.deliver_port));
      end
      if (a0.state_of(l0) != CL_IS_D) begin
        csw_log::error($sformatf("agent 0's read ended in %s before agent 1 answered its copy",
                                 a0.state_of(l0).name()));
      end
      a1.late_at[0] = env.cycle;
      wait_stable(a0, l0);
      if (!a0.holds(l0) || a0.errors_seen != errors_before) begin
        csw_log::error("agent 0's read did not complete with data after agent 1's answer");
      end
    end
    if (!aliased && csw_log::errors == 0) begin
      csw_log::error($sformatf("no copy to agent 1 came from entry %0d in %0d reads",
                               late.hdr.agent_mask[7:0], ROUNDS));
    end

    a1.answer_delay = 0;
    coh_drain();
    if (late.grp != null && late.grp.done) csw_log::error("the late answer was delivered");
    clear_errors();
    env.model.err_status = '0;
    foreach (env.model.err_count[t]) env.model.err_count[t] = 0;
    env.model.clear_capture();
    coh_end();
  endtask

  // A silent home's late snoop for a read that timed out, sent after the
  // requester's next read of the line reached the home. The late snoop names
  // the first read's txn_id, so it is handled as any other snoop, and the
  // second read's own snoop must still be answered and its read completed.
  // Agent 1 holds the line unless alone is set.
  localparam int LATE_SNOOP_TRK_TICKS = 10;

  task test_coh_late_snoop_newer_read(opcode_e second_op, bit alone);
    logic [ADDR_W-1:0]   x = line_addr(1, 57, 600);
    csw_coh_agent        a;
    csw_coh_agent        b;
    csw_coh_home         h;
    csw_coh_snoop        late;
    csw_coh_snoop        own;
    bit [MAX_AGENTS-1:0] all;
    bit [MAX_AGENTS-1:0] sharers = '0;
    int                  first_txn;
    int                  second_txn;
    int                  a_agent;
    int                  b_agent;
    int                  waited;
    longint              start;

    coh_build(2);
    coh_start();
    a = agent[0];
    b = agent[1];
    h = home[0];
    a_agent = env.coh.agent_of_node(a.node);
    b_agent = env.coh.agent_of_node(b.node);
    all = env.coh.configured();
    env.coh.home_map[x] = h.node;
    apb_write(env.reg_trk_timeout, LATE_SNOOP_TRK_TICKS);
    env.coh.allow_trk_timeout = 1'b1;
    if (!alone) begin
      b.request(OP_RD_SHARED, x);
      wait_stable(b, x);
      sharers[b_agent] = 1'b1;
    end
    coh_drain();

    // The home keeps the first read and sends no snoop for it
    h.hold_requests = 1'b1;
    a.request(OP_RD_SHARED, x);
    first_txn = int'(a.last_request.hdr.txn_id);
    wait_held(h, 1);
    wait_stable(a, x, (LATE_SNOOP_TRK_TICKS + 4) * TICK_CYCLES + 200);
    if (a.errors_seen != 1) begin
      csw_log::error($sformatf("agent 0's read to a silent home ended with %0d error completions, expected one DATA_ERR",
                               a.errors_seen));
    end
    $display("COH late snoop: DATA_ERR for txn %0d by cycle %0d", first_txn, env.cycle);

    // The second read reaches the home, then the home serves the first
    a.request(second_op, x);
    second_txn = int'(a.last_request.hdr.txn_id);
    wait_held(h, 2);
    if (csw_log::errors != 0) return;
    start = env.cycle;
    $display("COH late snoop: %s txn %0d at the home, late snoop for txn %0d sent in cycle %0d",
             op_name(second_op), second_txn, first_txn, start);
    h.release_all();

    // The second read completes with data after its own snoop
    waited = 0;
    while (!a.holds(x) && waited < 3000 && csw_log::errors == 0) begin
      wait_cycles(1);
      waited++;
    end
    if (!a.holds(x)) begin
      csw_log::error($sformatf("agent 0's %s (txn %0d) not completed %0d cycles after the late snoop, line in %s",
                               op_name(second_op), second_txn, env.cycle - start,
                               a.state_of(x).name()));
      show_owed();
    end

    // Each snoop was handled on its own: copies to the sharers, RSP_FLT for
    // the rest
    late = null;
    own = null;
    foreach (env.coh.snoops[i]) begin
      if (env.coh.snoops[i].hdr.addr != x || env.coh.snoops[i].cycle < start) continue;
      if (int'(env.coh.snoops[i].hdr.txn_id) == first_txn) late = env.coh.snoops[i];
      if (int'(env.coh.snoops[i].hdr.txn_id) == second_txn) own = env.coh.snoops[i];
    end
    if (late == null || own == null) begin
      csw_log::error($sformatf("home snoops of line %0h not seen: late %0d, own %0d", x,
                               late != null, own != null));
    end else begin
      bit [MAX_AGENTS-1:0] flt = all & ~sharers;
      $display("COH late snoop: late snoop copies %0h RSP_FLT %0h closed %0d; own snoop copies %0h RSP_FLT %0h closed %0d",
               late.copies, late.flt, late.closed, own.copies, own.flt, own.closed);
      if (!late.closed || late.copies != sharers || late.flt != flt || late.err != '0) begin
        csw_log::error($sformatf("late snoop of txn %0d: copies %0h RSP_FLT %0h RSP_ERR %0h, expected copies %0h and RSP_FLT %0h",
                                 first_txn, late.copies, late.flt, late.err, sharers, flt));
      end
      if (!own.closed || own.copies != sharers || own.flt != flt || own.err != '0) begin
        csw_log::error($sformatf("own snoop of txn %0d: copies %0h RSP_FLT %0h RSP_ERR %0h, expected copies %0h and RSP_FLT %0h",
                                 second_txn, own.copies, own.flt, own.err, sharers, flt));
      end
    end
    if (a.errors_seen != 1) csw_log::error("the second read ended in an error completion");

    // A hung line would only run the drain out
    if (csw_log::errors != 0) return;

    // The line moves on
    b.request(OP_RD_SHARED, x);
    io[0].issue(OP_RD_CUR, x);
    wait_stable(b, x);
    coh_drain();
    apb_write(env.reg_trk_timeout, 32'h1000);
    clear_errors();
    env.model.err_status = '0;
    foreach (env.model.err_count[t]) env.model.err_count[t] = 0;
    env.model.clear_capture();
    coh_end();
  endtask

  // A silent home's read ends in the switch's DATA_ERR while the
  // requester's partner keeps all its data credit, and the home's late
  // snoop and CMP_DATA of that read follow. Once the credit comes back the
  // DATA_ERR must reach the requester first (coherence specification,
  // Timeouts), so the late data finds no read in flight and is dropped.
  task test_coh_silent_order();
    logic [ADDR_W-1:0] x = line_addr(1, 58, 610);
    csw_coh_agent      a;
    csw_coh_home       h;
    int                port;
    int                first_txn;
    int                errors_before;
    longint            data_before;

    coh_build(2);
    coh_start();
    a = agent[0];
    h = home[0];
    port = a.ports[0];
    env.coh.home_map[x] = h.node;
    apb_write(env.reg_trk_timeout, LATE_SNOOP_TRK_TICKS);
    env.coh.allow_trk_timeout = 1'b1;
    coh_drain();
    starve_port(port, 4'b1000, 1'b1);

    // The home keeps the read until the switch has queued its DATA_ERR
    errors_before = a.errors_seen;
    data_before = env.port[port].rcvd_cls_flits[CLS_DAT];
    h.hold_requests = 1'b1;
    a.request(OP_RD_SHARED, x);
    first_txn = int'(a.last_request.hdr.txn_id);
    wait_held(h, 1);
    wait_cycles((LATE_SNOOP_TRK_TICKS + 4) * TICK_CYCLES + 200);
    if (csw_log::errors != 0) return;
    if (a.state_of(x) != CL_IS_D) begin
      csw_log::error($sformatf("agent 0's read ended in %s while its port had no data credit",
                               a.state_of(x).name()));
    end

    // The late snoop and CMP_DATA, which then waits at the same egress
    h.release_all();
    wait_cycles(1500);
    if (env.port[port].rcvd_cls_flits[CLS_DAT] != data_before) begin
      csw_log::error("a data flit left on the port without data credit");
    end
    $display("COH silent order: credit back for txn %0d in cycle %0d", first_txn, env.cycle);
    feed_port(port);
    wait_stable(a, x);
    wait_cycles(500);
    if (a.errors_seen != errors_before + 1 || a.holds(x)) begin
      csw_log::error($sformatf("agent 0's read to a silent home ended in %s with %0d error completions, expected I and one DATA_ERR",
                               a.state_of(x).name(), a.errors_seen - errors_before));
    end
    if (csw_log::errors != 0) return;

    // The line moves on
    a.request(OP_RD_SHARED, x);
    wait_stable(a, x);
    coh_drain();
    apb_write(env.reg_trk_timeout, 32'h1000);
    clear_errors();
    env.model.err_status = '0;
    foreach (env.model.err_count[t]) env.model.err_count[t] = 0;
    env.model.clear_capture();
    coh_end();
  endtask

  task wait_answer(csw_coh_agent a, int limit = 2000);
    int waited = 0;
    while (a.late_q.size() == 0 && waited < limit && csw_log::errors == 0) begin
      wait_cycles(1);
      waited++;
    end
    if (a.late_q.size() == 0) csw_log::error($sformatf("%s: no snoop copy answered in %0d cycles", a.name, limit));
  endtask

  // Operations of one set back to back
  task test_coh_pipe_same_set();
    csw_coh_agent a0;
    csw_coh_agent a1;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    a1 = agent[1];
    for (int gap = 0; gap < 8; gap++) begin
      logic [ADDR_W-1:0] l0 = line_addr(0, 53, 400 + 2 * gap);
      logic [ADDR_W-1:0] l1 = line_addr(0, 53, 401 + 2 * gap);
      a1.request(OP_RD_SHARED, l1);
      coh_drain();
      a1.request(a1.state_of(l1) == CL_M ? OP_WRITE_BACK : OP_CLEAN_EVICT, l1);
      wait_cycles(gap);
      a0.request(OP_RD_SHARED, l0);
      coh_drain();
      io[0].issue(OP_RD_CUR, l0);
      io[0].issue(OP_RD_CUR, l1);
      coh_drain();
    end
    coh_end();
  endtask

  // Two Lookups in different sets one cycle apart take their own entries
  task test_coh_pipe_tracker_alloc();
    csw_coh_agent a0;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    for (int i = 0; i < 8; i++) begin
      a0.request(OP_RD_SHARED, line_addr(1, 60 + 2 * i, 8));
      a0.request(OP_RD_SHARED, line_addr(1, 61 + 2 * i, 8));
      coh_drain();
      a0.request(OP_RD_SHARED, line_addr(1, 90 + i, 8));
      coh_drain();
    end
    coh_end();
  endtask

  // Many parked Lookups behind open reads, more than the pending table holds
  task test_coh_pipe_pending_overflow();
    logic [ADDR_W-1:0] lines[$];
    csw_coh_agent      a0;
    coh_build(2);
    coh_start();
    a0 = agent[0];
    for (int i = 0; i < 8; i++) lines.push_back(line_addr(i % 4, 70 + i, 9));
    starve_port(a0.ports[0], 4'b1000, 1'b1);
    foreach (lines[i]) a0.request(OP_RD_SHARED, lines[i]);
    wait_cycles(300);
    for (int k = 1; k < agent.size(); k++) begin
      agent[k].max_outstanding = 16;
      foreach (lines[i]) agent[k].request(OP_RD_SHARED, lines[i]);
    end
    wait_cycles(600);
    feed_port(a0.ports[0]);
    coh_end();
  endtask

  task run_coh_test(string name, output bit found);
    found = name.substr(0, 3) == "coh_";
    if (found && !cfg.filter_present) begin
      csw_log::error($sformatf("%s needs a build with the snoop filter", name));
      return;
    end
    found = 1'b1;
    case (name)
      "coh_flows":                     test_coh_random(16, 3000, 5);
      "coh_random":                    test_coh_random(4, 6000, 20);
      "coh_broadcast":                 test_coh_broadcast();
      "coh_capacity":                  test_coh_capacity();
      "coh_bi_reqfull":                test_coh_bi_reqfull();
      "coh_zero_credit":               test_coh_zero_credit();
      "coh_snoop_stall":               test_coh_snoop_stall();
      "coh_timeout":                   test_coh_timeout();
      "coh_reset":                     test_coh_reset();
      "coh_ecc":                       test_coh_ecc();
      "coh_regs":                      test_coh_regs();
      "perf_filter_rate":              test_coh_perf_rate();
      "perf_filter_rate_nosharer":     test_coh_perf_rate(1'b0);
      "perf_filter_rate_onesub":       test_coh_perf_rate(1'b1, 1'b1);
      "coh_init_buffered":             test_coh_init_buffered();
      "perf_coh_latency":              test_coh_perf_latency();
      "coh_snoop_overtakes_read_data": test_coh_snoop_overtakes_read_data();
      "coh_complete_before_tx":        test_coh_complete_before_tx();
      "coh_count_after_release":       test_coh_count_after_release();
      "coh_lookup_before_own_count":   test_coh_lookup_before_own_count();
      "coh_link_at_arrival_deadlock":  test_coh_link_at_arrival_deadlock();
      "coh_bi_generation_alias":       test_coh_bi_generation_alias();
      "coh_late_answer_alias":         test_coh_late_answer_alias();
      "coh_late_snoop_newer_read":     test_coh_late_snoop_newer_read(OP_RD_OWN, 1'b0);
      "coh_late_snoop_newer_read_alone": test_coh_late_snoop_newer_read(OP_RD_OWN, 1'b1);
      "coh_late_snoop_newer_shared":   test_coh_late_snoop_newer_read(OP_RD_SHARED, 1'b0);
      "coh_silent_order":              test_coh_silent_order();
      "coh_pipe_same_set":             test_coh_pipe_same_set();
      "coh_pipe_tracker_alloc":        test_coh_pipe_tracker_alloc();
      "coh_pipe_pending_overflow":     test_coh_pipe_pending_overflow();
      default:                         found = 1'b0;
    endcase
  endtask
endclass
