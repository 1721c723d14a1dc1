// Top-level tests, selected by +test=NAME
class csw_tests extends csw_tests_coh;

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  // Small mixed traffic between a few ports
  task test_smoke();
    start_switch();
    for (int i = 0; i < 40; i++) begin
      int src = i % cfg.num_ports;
      int cls = i % NUM_CLASSES;
      env.port[src].send(env.make_msg(env.random_op(cls), (src + 1 + i / 4) % cfg.num_ports));
    end
    end_checks();
  endtask

  // Identification, build, reset values, read-write fields, unmapped space
  task test_reg_access();
    logic [31:0] value;
    int          unmapped[$];
    int          build0 = csw_build0_pack(cfg.num_ports, cfg.vcs_per_class, cfg.flit_w == 512,
                                          cfg.fabric, cfg.num_agents);

    wait_links_up();
    apb_expect(env.reg_id, csw_id_value(), '1, "ID");
    if (csw_id_value() != CSW_ID_VALUE) csw_log::error("register header ID value differs from the specification");
    apb_expect(env.reg_build0, build0, 32'h003F_3F3F, "BUILD0");
    apb_expect(env.reg_build1, cfg.sf_entries / 1024, 32'h3FF, "BUILD1");
    apb_expect(env.reg_class_weight, 32'h0404_0404, '1, "CLASS_WEIGHT reset");
    apb_expect(env.reg_age_limit, 32'h10, 32'hFF, "AGE_LIMIT reset");
    apb_expect(env.reg_head_timeout, 32'h1000, 32'hFFFF, "HEAD_TIMEOUT reset");
    apb_expect(env.reg_trk_timeout, 32'h1000, 32'hFFFF, "TRK_TIMEOUT reset");
    apb_expect(env.reg_crd_timeout, 32'h1000, '1, "CRD_TIMEOUT reset");
    apb_expect(env.reg_crd_stalled, 0, '1, "CRD_STALLED reset");
    apb_expect(env.reg_err_status, 0, '1, "ERR_STATUS reset");
    apb_expect(env.reg_err_irq_en, 0, '1, "ERR_IRQ_EN reset");
    apb_expect(env.reg_err_cap_info, 0, '1, "ERR_CAP_INFO reset");
    for (int w = 0; w < 4; w++) apb_expect(env.reg_err_cap_hdr[w], 0, '1, "ERR_CAP_HDR reset");
    for (int t = 0; t < NUM_ERR_TYPES; t++) apb_expect(env.reg_err_count[t], 0, '1, "ERR_COUNT reset");
    for (int d = 0; d < ROUTE_ENTRIES; d++) apb_expect(env.reg_route[d], 0, '1, "ROUTE reset");

    // Read-only registers ignore writes without error
    apb_write(env.reg_id, 32'hFFFF_FFFF);
    apb_write(env.reg_build0, 32'h0);
    apb_write(env.reg_build1, 32'hFFFF_FFFF);
    apb_write(env.reg_crd_stalled, 32'hFFFF_FFFF);
    apb_expect(env.reg_crd_stalled, 0, '1, "CRD_STALLED after write");
    apb_expect(env.reg_id, csw_id_value(), '1, "ID after write");
    apb_expect(env.reg_build0, build0, 32'h003F_3F3F, "BUILD0 after write");
    apb_expect(env.reg_build1, cfg.sf_entries / 1024, 32'h3FF, "BUILD1 after write");

    // Read-write fields
    for (int i = 0; i < 4; i++) begin
      logic [31:0] pattern = env.rng.next();
      apb_write(env.reg_class_weight, pattern);
      apb_expect(env.reg_class_weight, pattern, '1, "CLASS_WEIGHT");
      apb_write(env.reg_age_limit, pattern);
      apb_expect(env.reg_age_limit, pattern, 32'hFF, "AGE_LIMIT");
      apb_write(env.reg_head_timeout, pattern | 32'h100);
      apb_expect(env.reg_head_timeout, pattern | 32'h100, 32'hFFFF, "HEAD_TIMEOUT");
      apb_write(env.reg_trk_timeout, pattern);
      apb_expect(env.reg_trk_timeout, pattern, 32'hFFFF, "TRK_TIMEOUT");
      apb_write(env.reg_crd_timeout, pattern);
      apb_expect(env.reg_crd_timeout, pattern & 32'hFFFF, '1, "CRD_TIMEOUT");
      apb_write(env.reg_err_irq_en, pattern);
      apb_expect(env.reg_err_irq_en, pattern, (32'h1 << NUM_ERR_TYPES) - 1, "ERR_IRQ_EN");
    end
    for (int d = 0; d < ROUTE_ENTRIES; d++) begin
      logic [31:0] pattern = env.rng.next();
      apb_write(env.reg_route[d], pattern);
      apb_expect(env.reg_route[d], pattern, 32'h00FF_FFFF, "ROUTE");
    end
    apb_write(env.reg_class_weight, 32'h0404_0404);
    apb_write(env.reg_age_limit, 32'h10);
    apb_write(env.reg_head_timeout, 32'h1000);
    apb_write(env.reg_crd_timeout, 32'h1000);
    apb_write(env.reg_err_irq_en, 32'h0);

    // Unmapped: error, zero data, no effect
    unmapped = '{16'h000C, 16'h0010, 16'h001C, 16'h0030, 16'h004C, 16'h0060, 16'h007C,
                 16'h0080 + 4 * NUM_ERR_TYPES, 16'h00FC, 16'h0400 + 8 * cfg.num_ports,
                 16'h0404 + 8 * cfg.num_ports, 16'h0800, 16'h1000, 16'hFFFC};
    if (cfg.fabric == 0) unmapped.push_back(16'h0340);
    if (cfg.sf_entries == 0) begin
      unmapped.push_back(16'h0200);
      unmapped.push_back(16'h0300);
    end
    foreach (unmapped[i]) begin
      apb_read(unmapped[i], value, 1'b1);
      if (value !== 32'h0) csw_log::error($sformatf("unmapped %04h read %08h", unmapped[i], value));
      apb_write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end
    apb_expect(env.reg_class_weight, 32'h0404_0404, '1, "CLASS_WEIGHT after unmapped writes");
    apb_expect(env.reg_err_status, 0, '1, "ERR_STATUS after unmapped writes");

    plan_identity_routes();
    program_routes();
    end_checks();
  endtask

  // Every opcode of every class between every pair of ports
  task test_sweep();
    int ops[$] = '{0, 1, 2, 3, 8, 9, 10, 11, 16, 17, 18, 19, 20, 21, 22, 24, 25, 26, 27, 28, 29};
    start_switch();
    set_sinks(4, 4);
    for (int src = 0; src < cfg.num_ports; src++) begin
      for (int dst = 0; dst < cfg.num_ports; dst++) begin
        foreach (ops[i]) begin
          csw_msg m = env.make_msg(ops[i], dst);
          m.hdr.poison = 1'b0;
          env.rebuild(m);
          env.port[src].send(m);
        end
      end
    end
    end_checks();
  endtask

  // Data of every length on every data VC, interleaved with other classes
  task test_multiflit();
    start_switch();
    set_stalls(30, 6);
    set_sinks(16, 8);
    for (int i = 0; i < 60 * cfg.num_ports; i++) begin
      int     src = env.rng.below(cfg.num_ports);
      int     cls = env.rng.chance(60) ? CLS_DAT : env.rng.below(3);
      csw_msg m = env.make_msg(env.random_op(cls), env.rng.below(cfg.num_ports),
                               cls == CLS_DAT ? 1 + i % MAX_PAYLOAD_FLITS : 0);
      m.hdr.poison = 1'b0;
      env.rebuild(m);
      if (env.rng.chance(20)) m.gap = env.rng.range(1, 4);
      env.port[src].send(m);
    end
    end_checks();
  endtask

  // Long runs of messages on one VC with no gaps
  task test_back_to_back();
    start_switch();
    set_sinks(0, 0);
    for (int src = 0; src < cfg.num_ports; src++) begin
      int cls = src % NUM_CLASSES;
      int dst = (src + 3) % cfg.num_ports;
      for (int i = 0; i < 60; i++) begin
        csw_msg m = env.make_msg(env.random_op(cls), dst, cls == CLS_DAT ? 1 + i % 4 : -1);
        m.hdr.poison = 1'b0;
        env.rebuild(m);
        m.vc = 0;
        env.port[src].send(m);
      end
    end
    end_checks();
  endtask

  // Agents that the random tests put in the agent table of a build with a
  // filter. Nothing answers their snoop copies, so the slices keep those
  // entries open to the end of the test.
  int random_agents;
  // Wait for the sweep to leave broadcast mode halfway, or leave it only if
  // the sweep is already over
  bit random_exit_wait = 1'b1;

  // Random traffic with backpressure everywhere and several candidates
  task run_random(int cycles, int stall, int sink_lat, int unroutable_pct);
    plan_random_routes(unroutable_pct);
    start_switch(1'b0);
    if (cfg.filter_present) begin
      for (int a = 0; a < random_agents; a++) begin
        apb_write(env.reg_agent[a], 32'h8000_0000 | ((20 + a) & 32'h3F) |
                                    ((32'(3 * a + 1) % cfg.num_ports) << 8));
      end
    end
    set_stalls(stall, 8);
    set_sinks(sink_lat, sink_lat / 2);
    for (int d = 0; d < 64; d++) if (d != NODE_SWITCH) env.gen_dst_ids.push_back(d);
    env.gen_ordered_pct = 40;
    env.gen_poison_pct = 5;
    env.gen_rate = 40;
    env.gen_on = 1'b1;
    for (int i = 0; i < cycles / 100; i++) begin
      wait_cycles(100);
      // Sinks of random ports slow down and speed up
      env.port[env.rng.below(cfg.num_ports)].sink_lat_max = env.rng.range(0, 24);
      // Halfway, the filter leaves broadcast mode under traffic, by the
      // procedure for a switch just out of reset
      if (cfg.filter_present && random_agents != 0 && i == cycles / 200) begin
        logic [31:0] status;
        if (random_exit_wait) wait_init_done();
        apb_read(env.reg_sf_status, status);
        if (status[0]) apb_write(env.reg_sf_ctrl, 32'h0);
      end
    end
  endtask

  task test_random();
    run_random(6000, 25, 12, 5);
    end_checks();
  endtask

  // Pool choice of every tx flit against the spending rule, under the
  // device flows with fast and slow credit returns
  task test_credit_spend();
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].strict_spend = 1'b1;
    test_devices();
  endtask

  // Spending rule while link partners reset and the credits are granted again
  task test_credit_relink();
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].strict_spend = 1'b1;
    test_link_reset();
  endtask

  task test_random_heavy();
    random_agents = 2;
    run_random(6000, 5, 24, 0);
    end_checks();
  endtask

  // Route-table writes while traffic, ordered domains included, runs
  task test_route_update();
    plan_random_routes(0);
    start_switch(1'b0);
    set_stalls(10, 4);
    set_sinks(12, 6);
    for (int d = 0; d < 16; d++) env.gen_dst_ids.push_back(d);
    env.gen_ordered_pct = 70;
    env.gen_poison_pct = 0;
    env.gen_rate = 50;
    env.gen_on = 1'b1;
    for (int i = 0; i < 120; i++) begin
      int d = env.rng.below(16);
      wait_cycles(env.rng.range(5, 40));
      apb_write(env.reg_route[d], random_route(3));
    end
    end_checks();
  endtask

  // Unroutable request, snoop, response and data
  task test_err_unroutable();
    int     ops[$] = '{0, 1, 2, 3, 8, 9, 10, 11, 16, 19, 22, 24, 26, 28};
    int     bad_ids[$] = '{40, 41, 42};
    csw_msg m;

    plan_identity_routes();
    route_plan[40] = '0;
    route_plan[41] = route_value(cfg.num_ports, MAX_PORTS - 1, 0, 1, 4'b0011);
    route_plan[42] = route_value(1, 2, 3, 4, 4'b0000);
    route_plan[NODE_BCAST] = route_value(cfg.num_ports + 1, 0, 0, 0, 4'b0001);
    start_switch(1'b0);
    program_routes();
    apb_write(env.reg_err_irq_en, 32'h1);

    // One at a time, the capture holds the first
    foreach (ops[i]) begin
      int src = (i * 5) % cfg.num_ports;
      m = env.make_msg(ops[i], bad_ids[i % 3]);
      m.hdr.poison = 1'b0;
      env.rebuild(m);
      env.port[src].send(m);
      wait_cycles(30);
      if (i == 0) begin
        if (env.irq !== 1'b1) csw_log::error("env.irq low after an enabled unroutable error");
      end
    end
    m = env.make_msg(OP_SNP_INV, NODE_BCAST);
    env.port[3].send(m);
    drain();
    check_errors();

    // Same cycle on two ports: the lower rx port is captured
    apb_write(env.reg_err_cap_info, 32'h8000_0000);
    apb_write(env.reg_err_status, 32'h1);
    wait_cycles(2);
    if (env.irq !== 1'b0) csw_log::error("env.irq high after the status was cleared");
    env.port[5].hold = 1'b1;
    env.port[2].hold = 1'b1;
    env.port[5].send(env.make_msg(OP_RD_SHARED, 40));
    env.port[2].send(env.make_msg(OP_CLEAN_EVICT, 41));
    wait_cycles(2);
    env.port[5].hold = 1'b0;
    env.port[2].hold = 1'b0;
    drain();
    check_errors();
    end_checks();
  endtask

  // Poisoned data becomes DATA_ERR with zero payload
  task test_err_poison();
    start_switch();
    apb_write(env.reg_err_irq_en, 32'h1 << ERR_POISON);
    for (int i = 0; i < 6 * cfg.num_ports; i++) begin
      int     src = env.rng.below(cfg.num_ports);
      csw_msg m = env.make_msg(env.random_op(CLS_DAT), env.rng.below(cfg.num_ports));
      m.hdr.poison = (i % 3) == 0;
      env.rebuild(m);
      env.port[src].send(m);
      if (i == 0) drain();
    end
    end_checks();
  endtask

  // Head timeout: a blocked egress, a short timeout, then the block lifts
  task test_err_timeout();
    int blocked = cfg.num_ports - 1;
    start_switch();
    apb_write(env.reg_err_irq_en, 32'h1 << ERR_HEAD_TIMEOUT);
    env.model.allow_timeout = 1'b1;
    env.port[blocked].sink_blocked = 1'b1;
    // The buffers of a multistage fabric would hold every message, so they
    // are filled first and the messages below wait at their queue heads.
    // The fabric keeps a queue per class and egress port, so the fill is of
    // requests, from a port of the same input element as the senders.
    fill_path(3, blocked, CLS_REQ);
    apb_write(env.reg_head_timeout, 32'h1);
    for (int i = 0; i < 120; i++) begin
      int     src = i % 3;
      int     cls = env.rng.chance(70) ? CLS_REQ : CLS_SNP;
      csw_msg m = env.make_msg(env.random_op(cls), blocked);
      if (m.hdr.opcode == OP_BI_SNP) m.hdr.opcode = OP_SNP_CUR;
      env.rebuild(m);
      env.port[src].send(m);
    end
    wait_cycles(1500);
    env.port[blocked].sink_blocked = 1'b0;
    drain();
    apb_write(env.reg_head_timeout, 32'h0);
    $display("head timeouts: %0d", env.model.timeouts);
    if (env.model.timeouts == 0) csw_log::error("no head timeout fired behind a blocked egress");
    end_checks();
  endtask

  // Flits without credit in each pool
  task test_err_no_credit();
    csw_msg m;
    int     blocked = cfg.num_ports - 1;
    start_switch();
    apb_write(env.reg_err_irq_en, 32'h1 << ERR_NO_CREDIT);

    // Request naming the protected pool
    m = env.make_msg(OP_RD_OWN, 1);
    m.nocredit_at = 0;
    m.nocredit_pool = POOL_PROT;
    env.port[2].send(m);
    drain();
    check_errors();

    // Second flit on a VC whose dedicated credit is still out
    m = env.make_msg(OP_RD_SHARED, 4);
    m.vc = 0;
    env.port[3].send(m);
    m = env.make_msg(OP_RD_SHARED, 5);
    m.vc = 0;
    m.nocredit_at = 0;
    m.nocredit_pool = POOL_DED;
    env.port[3].send(m);
    env.port[3].send(env.make_msg(OP_RD_CUR, 6));

    // Data whose payload flit has no credit
    m = env.make_msg(OP_CMP_DATA, 2, 3);
    m.vc = 0;
    m.nocredit_at = 2;
    m.nocredit_pool = POOL_DED;
    env.port[4].send(m);
    env.port[4].send(env.make_msg(OP_CMP_DATA, 2, 2));
    drain();

    // General pool used up behind a blocked egress, past every buffer of a
    // multistage fabric
    env.port[blocked].sink_blocked = 1'b1;
    fill_path(1, blocked, CLS_REQ);
    m = env.make_msg(OP_RD_SHARED, 2);
    m.nocredit_at = 0;
    m.nocredit_pool = POOL_GEN;
    m.vc = 0;
    env.port[1].pend[0].push_front(m);
    m.src_port = 1;
    wait_cycles(50);
    env.port[blocked].sink_blocked = 1'b0;
    end_checks();
  endtask

  // Extra credits returned to the switch tx
  task test_err_overflow();
    start_switch();
    apb_write(env.reg_err_irq_en, 32'h1 << ERR_CRD_OVERFLOW);
    for (int i = 0; i < 40; i++) env.port[i % cfg.num_ports].send(env.make_msg(OP_RD_CUR, 2));
    drain();
    env.port[2].inject_overflow(POOL_DED, 0);
    drain();
    check_errors();
    env.port[5].inject_overflow(POOL_PROT, 0);
    wait_cycles(5);
    env.port[6].inject_overflow(POOL_GEN, 1);
    drain();
    // The switch must not send on the dropped credits
    for (int i = 0; i < 200; i++) begin
      int dst = 2 + (i % 5);
      env.port[i % cfg.num_ports].send(env.make_msg(env.random_op(i % 4), dst));
    end
    end_checks();
  endtask

  // Capture of a tx error on every port in turn
  task test_err_capture();
    start_switch();
    for (int p = 0; p < cfg.num_ports; p++) begin
      apb_write(env.reg_err_cap_info, 32'h8000_0000);
      env.port[p].inject_overflow(POOL_DED, 0);
      drain();
      check_errors();
    end
    end_checks();
  endtask

  // Malformed headers and framing, each followed by a good message
  task send_malformed(int src, csw_msg m);
    csw_msg      good;
    logic [31:0] value;
    if (m.vc < 0) m.vc = 0;
    env.port[src].send(m);
    good = env.make_msg(env.random_op(m.side_cls), 1);
    good.hdr.poison = 1'b0;
    env.rebuild(good);
    good.vc = m.vc;
    env.port[src].send(good);
    drain();
    apb_read(env.reg_err_count[ERR_MALFORMED], value);
    if (value[15:0] != 16'(env.model.err_count[ERR_MALFORMED])) begin
      csw_log::error($sformatf("malformed count %0d, expected %0d, after %s sideband class %0d last at flit %0d",
                               value[15:0], env.model.err_count[ERR_MALFORMED], hdr_str(m.hdr),
                               m.side_cls, m.last_at));
      env.model.err_count[ERR_MALFORMED] = value[15:0];
    end
  endtask

  task test_err_malformed();
    csw_msg m;
    int     bad_ops[$] = '{4, 7, 12, 15, 23, 30, 31};
    start_switch();
    apb_write(env.reg_err_irq_en, 32'h1 << ERR_MALFORMED);

    // Opcodes not in the table
    foreach (bad_ops[i]) begin
      m = env.make_msg(bad_ops[i], 1, 0);
      m.side_cls = cls_e'(op_class(bad_ops[i]));
      if (i == 0) begin
        send_malformed(i % cfg.num_ports, m);
        check_errors();
      end else begin
        send_malformed(i % cfg.num_ports, m);
      end
    end

    // Class of the opcode differs from the sideband
    m = env.make_msg(OP_RD_SHARED, 1);
    m.side_cls = CLS_RSP;
    send_malformed(1, m);
    m = env.make_msg(OP_CMP_DATA, 1, 1);
    m.side_cls = CLS_SNP;
    send_malformed(2, m);

    // Length against the class rule
    m = env.make_msg(OP_RD_CUR, 1, 1);
    send_malformed(3, m);
    m = env.make_msg(OP_CMP_DATA, 1, 0);
    send_malformed(4, m);
    m = env.make_msg(OP_WRITE_BACK, 1, 5);
    send_malformed(5, m);

    // Last early: the flit with last ends the message
    m = env.make_msg(OP_CMP_DATA, 1, 3);
    m.last_at = 2;
    send_malformed(6, m);
    m = env.make_msg(OP_RSP_I_DATA, 1, 2);
    m.last_at = 0;
    send_malformed(7, m);

    // Last missing: flits are dropped up to the next last
    m = env.make_msg(OP_CMP_DATA, 1, 1);
    m.flit.push_back(env.rng.bits() & cfg.flit_mask());
    m.flit.push_back(env.rng.bits() & cfg.flit_mask());
    m.last_at = 3;
    send_malformed(0, m);
    m = env.make_msg(OP_RD_SHARED, 1);
    m.flit.push_back(env.rng.bits() & cfg.flit_mask());
    m.last_at = 1;
    send_malformed(1, m);

    // Switch and broadcast IDs
    m = env.make_msg(OP_RD_SHARED, NODE_SWITCH);
    send_malformed(2, m);
    m = env.make_msg(OP_BI_RSP, NODE_SWITCH);
    send_malformed(3, m);
    m = env.make_msg(OP_RD_OWN, NODE_BCAST);
    send_malformed(4, m);
    m = env.make_msg(OP_BI_SNP, NODE_BCAST);
    send_malformed(5, m);
    m = env.make_msg(OP_CMP_DATA, NODE_BCAST, 1);
    send_malformed(6, m);
    end_checks();
  endtask

  // Device models running their unicast flows
  task build_devices();
    int homes[$];
    int first_home = cfg.num_ports - 6 + (cfg.num_ports == 8 ? 2 : 0);
    int io_first = cfg.num_ports - 2;
    plan_identity_routes();
    // Memory chiplets have two links each, so their IDs have two candidates
    for (int p = first_home; p < io_first; p += 2) begin
      int ports[$] = '{p, p + 1};
      csw_home_agent h = new(env, $sformatf("home%0d", p), p, ports);
      h.active = 1'b1;
      env.add_device(h);
      homes.push_back(p);
      route_plan[p] = route_value(p, p + 1, 0, 0, 4'b0011);
      route_plan[p + 1] = route_value(p + 1, p, 0, 0, 4'b0011);
    end
    for (int p = 0; p < first_home; p++) begin
      int ports[$] = '{p};
      csw_caching_agent c = new(env, $sformatf("cache%0d", p), p, ports, homes);
      c.active = 1'b1;
      env.add_device(c);
    end
    for (int p = io_first; p < cfg.num_ports; p++) begin
      int ports[$] = '{p};
      csw_io_agent a = new(env, $sformatf("io%0d", p), p, ports, homes);
      a.active = 1'b1;
      env.add_device(a);
    end
  endtask

  task test_devices();
    build_devices();
    start_switch(1'b0);
    set_stalls(10, 4);
    set_sinks(8, 4);
    wait_cycles(5000);
    foreach (env.dev[i]) env.dev[i].active = 1'b0;
    end_checks();
    foreach (env.dev[i]) begin
      if (env.dev[i].sent == 0 || env.dev[i].received == 0) begin
        csw_log::error($sformatf("%s sent %0d and received %0d messages", env.dev[i].name,
                                 env.dev[i].sent, env.dev[i].received));
      end
    end
  endtask

  // Block reset alone in mid-traffic
  task test_reset_mid();
    random_agents = 2;
    random_exit_wait = 1'b0;
    run_random(800, 10, 8, 0);
    void'(env.start_reset(3 + env.rng.below(4)));
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b1;
    wait_cycles(10);
    wait_links_up();
    check_errors();
    apb_expect(env.reg_route[5], 0, '1, "ROUTE after reset");
    // The filter is back in broadcast mode with an empty agent table
    if (cfg.filter_present) begin
      apb_expect(env.reg_sf_status, 32'h2, 32'h2, "SF_STATUS.broadcast after reset");
      apb_expect(env.reg_agent[0], 32'h0, '1, "AGENT[0] after reset");
    end
    program_routes();
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b0;
    wait_cycles(1500);
    end_checks();
  endtask

  // A flit and APB accesses in the first cycles after reset
  task test_reset_first();
    csw_apb_req early;
    csw_apb_req late;
    longint     rise;
    csw_msg     m;
    start_switch();
    for (int i = 0; i < 40; i++) env.port[i % cfg.num_ports].send(env.make_msg(OP_RD_CUR, 1));
    drain();
    rise = env.start_reset(4);
    m = env.make_msg(OP_RD_SHARED, 1);
    env.port[0].force_at = rise + 2;
    env.port[0].force_data = m.flit[0];
    env.port[0].force_side = '{cls: CLS_REQ, vc: 0, last: 1'b1, pool: POOL_DED};
    // Setup phase in the first cycle with rst_ni high, the next one after it
    while (env.cycle < rise - 1) @(posedge vif.clk);
    early = env.apb.push(1'b0, env.reg_id, '0);
    early.start_at = rise;
    late = env.apb.push(1'b0, env.reg_build1, '0);
    while (!late.done) @(posedge vif.clk);
    if (early.done_cycle < rise + 2) begin
      csw_log::error($sformatf("APB access started at reset release completed in cycle %0d, before the block left reset (%0d)",
                               early.done_cycle, rise + 2));
    end
    if (early.done_cycle > rise + 6) begin
      csw_log::error($sformatf("APB access started at reset release held until cycle %0d",
                               early.done_cycle));
    end
    if (early.rdata !== csw_id_value()) csw_log::error($sformatf("ID read %08h after reset", early.rdata));
    if (late.rdata[9:0] !== 10'(cfg.sf_entries / 1024)) csw_log::error($sformatf("BUILD1 read %08h after reset", late.rdata));
    wait_links_up();
    check_errors();
    start_switch();
    for (int i = 0; i < 40; i++) env.port[i % cfg.num_ports].send(env.make_msg(env.random_op(i % 4), 2));
    end_checks();
  endtask

  // Link partner reset alone in mid-traffic, with a flit while it is down
  task test_link_reset();
    csw_msg m;
    run_random(600, 10, 8, 0);
    for (int i = 0; i < 6; i++) begin
      int p = env.rng.below(cfg.num_ports);
      env.port[p].partner_down_left = env.rng.range(8, 40);
      if (i == 2) begin
        m = env.make_msg(OP_RD_SHARED, 1);
        env.port[p].force_at = env.cycle + 4;
        env.port[p].force_data = m.flit[0];
        env.port[p].force_side = '{cls: CLS_REQ, vc: 0, last: 1'b1, pool: POOL_GEN};
      end
      wait_cycles(env.rng.range(20, 200));
    end
    wait_cycles(300);
    end_checks();
  endtask

  // A message routed to a port whose link falls a few cycles after the
  // message arrived is kept and sent once the link is up again. Each class
  // is tried at every offset from 0 to 13 cycles between the header on rx
  // and the partner's fall, with the egress idle, busy sending data from
  // another port, and out of tx credit with messages waiting for it.
  task test_link_cut_queued();
    int     target = 0;
    int     source = 2;
    int     other = 3;
    csw_msg m;
    start_switch();
    for (int mode = 0; mode < 3; mode++) begin
      for (int offset = 0; offset < 14; offset++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          if (mode == 1) begin
            for (int i = 0; i < 3; i++) env.port[other].send(plain_msg(OP_WR_POSTED, target, MAX_PAYLOAD_FLITS));
          end
          if (mode == 2) begin
            env.port[target].sink_blocked = 1'b1;
            for (int i = 0; i < 70; i++) env.port[other].send(plain_msg(env.random_op(i % NUM_CLASSES), target));
            wait_cycles(120);
          end
          m = plain_msg(env.random_op(cls), target);
          env.port[source].send(m);
          while (m.hdr_cycle < 0) wait_cycles(1);
          wait_cycles(offset);
          env.port[target].partner_down_left = 12;
          wait_cycles(2);
          env.port[target].sink_blocked = 1'b0;
          drain();
        end
      end
    end
    end_checks();
  endtask

  // Block reset asserted between clock edges in mid-traffic, a quarter, a
  // half and most of a period after an edge. Every port-facing output is
  // watched for a change away from a rising edge of clk_i, and the outputs
  // must be idle from the first edge after the fall. After each reset an APB
  // read starts in the first cycle with rst_ni high, and the traffic runs
  // again.
  task test_reset_between_edges();
    real        offsets[3] = '{2.5, 5.0, 9.0};
    csw_apb_req early;
    longint     rise;
    random_agents = 0;
    run_random(400, 10, 8, 0);
    env.pin_watch = 1'b1;
    foreach (offsets[i]) begin
      int     faults = env.pin_faults;
      int     active = env.entering_active;
      longint low = env.cycle + 1;
      env.rst_fall_ns = offsets[i];
      rise = env.start_reset(3 + env.rng.below(4));
      for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b1;
      while (env.cycle < rise - 1) wait_cycles(1);
      early = env.apb.push(1'b0, env.reg_id, '0);
      early.start_at = rise;
      while (!early.done) wait_cycles(1);
      $display("RESET fall %0.1f ns after the edge of cycle %0d: %0d outputs active in that cycle, %0d pin changes away from an edge",
               offsets[i], low, env.entering_active - active,
               env.pin_faults - faults);
      if (early.done_cycle < rise + 2 || early.done_cycle > rise + 6) begin
        csw_log::error($sformatf("APB access started at reset release (cycle %0d) completed in cycle %0d",
                                 rise, early.done_cycle));
      end
      if (early.rdata !== csw_id_value()) csw_log::error($sformatf("ID read %08h after reset", early.rdata));
      wait_links_up();
      check_errors();
      program_routes();
      for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b0;
      wait_cycles(500);
    end
    if (env.entering_active == 0) csw_log::error("no output was active in a cycle in which the reset fell");
    foreach (env.pin_moved_ports[name]) begin
      $display("RESET %s moved away from an edge on ports %0h", name, env.pin_moved_ports[name]);
    end
    end_checks();
  endtask

  // A port's link_ready_i falls between clock edges while complete messages
  // for the port are held in the switch: the egress is busy with a stream of
  // three-flit data messages from two ports, and the fall is placed in the
  // cycle before a tx header, in its cycle or in the cycle after, a quarter,
  // a half and most of a period after the edge. A last round holds the
  // messages because the partner returns no credit. Every held message must
  // leave once, after the link is up again.
  localparam int DROP_DOWN_CYCLES = 12;

  function bit stream_steady(longint hdr_cycles[$]);
    int n = hdr_cycles.size();
    return n >= 2 && hdr_cycles[n-1] - hdr_cycles[n-2] == 3;
  endfunction

  task test_link_drop_between_edges();
    int     target = 1;
    int     sources[2] = '{3, 5};
    real    offsets[3] = '{2.5, 5.0, 9.0};
    int     aligned[3] = '{0, 0, 0};
    csw_msg msgs[$];
    start_switch();
    env.pin_watch = 1'b1;
    env.port[target].sink_lat_max = 0;
    env.port[target].ret_lat_max = 0;
    env.port[target].keep_hdr_cycles = 1'b1;
    for (int round = 0; round < 10; round++) begin
      int     align = round % 3 - 1;
      int     held = 0;
      int     hit = -2;
      longint first;
      longint fall;
      longint back;
      int     waited = 0;
      msgs.delete();
      env.port[target].hdr_cycles.delete();
      env.port[target].ready_fall_ns = offsets[(round / 3) % 3];
      if (round == 9) begin
        // No credit: every message waits in the switch
        for (int c = 0; c < NUM_CLASSES; c++) env.port[target].crd_hold_cls[c] = 1'b1;
        env.port[target].crd_hold_shared = 1'b1;
        env.port[target].partner_down_left = 4;
        wait_cycles(30);
        for (int i = 0; i < 12; i++) begin
          msgs.push_back(plain_msg(env.random_op(i % NUM_CLASSES), target));
          env.port[sources[i % 2]].send(msgs[$]);
        end
        wait_cycles(60);
        fall = env.cycle + 1;
      end else begin
        for (int i = 0; i < 16; i++) begin
          msgs.push_back(plain_msg(OP_WR_POSTED, target, 2));
          env.port[sources[i % 2]].send(msgs[$]);
        end
        // Once two headers came three cycles apart, the next ones follow
        // every three cycles while the stream lasts
        while (!stream_steady(env.port[target].hdr_cycles) && waited < 200) begin
          wait_cycles(1);
          waited++;
        end
        if (!stream_steady(env.port[target].hdr_cycles)) begin
          csw_log::error($sformatf("no steady header stream on port %0d in 200 cycles", target));
          return;
        end
        first = env.port[target].hdr_cycles[$];
        fall = first + 6 + align;
        while (env.cycle < fall - 1) wait_cycles(1);
      end
      env.port[target].partner_down_left = DROP_DOWN_CYCLES;
      wait_cycles(3);
      foreach (msgs[i]) if (msgs[i].grp != null && !msgs[i].grp.done && !msgs[i].grp.lost) held++;
      // The header due in cycle first + 6 is placed against the fall when
      // the stream kept its pace up to the fall
      if (round < 9) begin
        longint due = first + 6;
        bit     steady = 1'b0;
        bit     seen_due = 1'b0;
        foreach (env.port[target].hdr_cycles[i]) begin
          if (env.port[target].hdr_cycles[i] == due - 3) steady = 1'b1;
          if (env.port[target].hdr_cycles[i] == due) seen_due = 1'b1;
        end
        if (steady && (align < 0 || seen_due)) hit = align;
      end
      if (round == 9) begin
        for (int c = 0; c < NUM_CLASSES; c++) env.port[target].crd_hold_cls[c] = 1'b0;
        env.port[target].crd_hold_shared = 1'b0;
      end
      back = fall + DROP_DOWN_CYCLES;
      drain();
      $display("LINK round %0d: fall %0.1f ns into cycle %0d, %s, %0d messages held",
               round, env.port[target].ready_fall_ns, fall,
               hit == -2 ? "no header due next to it" : (hit == 0 ? "in the cycle of a header" :
               (hit == 1 ? "in the cycle after a header" : "in the cycle before a header due")),
               held);
      if (hit != -2) aligned[hit + 1]++;
      if (round < 9 && hit == -2) begin
        // The pace broke before the fall
        $write("LINK round %0d: tx headers in cycles", round);
        foreach (env.port[target].hdr_cycles[i]) $write(" %0d", env.port[target].hdr_cycles[i]);
        $display("");
      end
      if (held == 0) csw_log::error($sformatf("round %0d: no message held for port %0d at the fall", round, target));
      foreach (msgs[i]) begin
        csw_group g = msgs[i].grp;
        if (g == null || g.lost) continue;
        if (!g.done) csw_log::error($sformatf("round %0d: tag %0d not delivered", round, msgs[i].tag));
        else if (g.deliver_cycle > fall + 1 && g.deliver_cycle < back) begin
          csw_log::error($sformatf("round %0d: tag %0d delivered in cycle %0d while the link was down",
                                   round, msgs[i].tag, g.deliver_cycle));
        end
      end
    end
    $display("LINK alignments: %0d falls one cycle before a header due, %0d in its cycle, %0d one after",
             aligned[0], aligned[1], aligned[2]);
    if (aligned[0] == 0 || aligned[1] == 0 || aligned[2] == 0) begin
      csw_log::error("the falls did not meet every alignment against the tx headers");
    end
    end_checks();
  endtask

  // The link partners leave reset before and long after the switch
  task test_link_stagger();
    for (int p = 0; p < cfg.num_ports; p++) begin
      env.port[p].partner_down_left = (p % 3 == 0) ? 0 : env.rng.range(1, 300);
    end
    plan_random_routes(0);
    for (int d = 0; d < 62; d++) env.gen_dst_ids.push_back(d);
    env.gen_rate = 30;
    env.gen_on = 1'b1;
    wait_cycles(20);
    program_routes();
    wait_links_up(600);
    wait_cycles(1500);
    end_checks();
  endtask

  // Error completions never split a multi-flit message on its egress VC
  task test_contiguity();
    int target = 1;
    plan_identity_routes();
    route_plan[61] = '0;
    start_switch(1'b0);
    env.port[target].sink_lat_max = 20;
    for (int i = 0; i < 40; i++) begin
      csw_msg m = env.make_msg(OP_CMP_DATA, target, MAX_PAYLOAD_FLITS);
      m.hdr.poison = 1'b0;
      env.rebuild(m);
      m.gap = 3;
      env.port[2 + i % 3].send(m);
      // Other classes to the same egress spread the data flits out
      env.port[5].send(env.make_msg(env.random_op(CLS_RSP), target));
      env.port[6].send(env.make_msg(OP_SNP_INV, target));
      // Unroutable reads from the target answer on its own data VC
      m = env.make_msg(env.rng.chance(50) ? OP_RD_SHARED : OP_RD_OWN, 61);
      env.port[target].send(m);
      wait_cycles(env.rng.range(0, 12));
    end
    end_checks();
  endtask

  // A measured figure as a row of the README's results table
  function void perf_row(string figure, string result, string target);
    string build;
    if (!$value$plusargs("build=%s", build)) build = cfg.name;
    $display("PERF | %s | %s | %s | %s | `make dv-perf` |", figure, build, result, target);
  endfunction

  // Zero-load latency of single-flit messages from every port, one at a time
  task measure_latency(int op, output int worst, output int best);
    worst = 0;
    best = 1000;
    for (int i = 0; i < 2 * cfg.num_ports; i++) begin
      int     src = i % cfg.num_ports;
      int     dst = (i * 7 + 3) % cfg.num_ports;
      csw_msg m = env.make_msg(op, dst);
      env.port[src].send(m);
      drain();
      if (m.grp == null || !m.grp.done || m.grp.lost) continue;
      worst = (m.grp.deliver_cycle - m.hdr_cycle > worst) ? m.grp.deliver_cycle - m.hdr_cycle : worst;
      best = (m.grp.deliver_cycle - m.hdr_cycle < best) ? m.grp.deliver_cycle - m.hdr_cycle : best;
    end
  endtask

  // Zero-load latency of a single-flit request that no slice handles
  task test_perf_latency();
    int worst;
    int best;
    int target = 0;
    start_switch();
    set_sinks(0, 0);
    measure_latency(OP_RD_CUR, worst, best);
    // Targets of the coherent build (flat, 16 ports) and the pooling build
    // (multistage, 32 ports, 2 VCs per class, 256-bit flits)
    if (cfg.fabric == 0 && cfg.num_ports == 16) target = 6;
    if (cfg.fabric != 0 && cfg.num_ports == 32 && cfg.vcs_per_class == 2 && cfg.flit_w == 256) begin
      target = 10;
    end
    perf_row("Zero-load latency, single-flit request, rx to tx",
             $sformatf("%0d cycles (min %0d)", worst, best),
             target > 0 ? $sformatf("at most %0d", target) : "none set");
    if (target > 0 && worst > target) begin
      csw_log::error($sformatf("zero-load latency %0d cycles, target at most %0d", worst, target));
    end
    end_checks();
  endtask

  // Saturation throughput under uniform random unicast traffic
  task test_perf_throughput();
    perf_saturation("", 1'b1);
  endtask

  task perf_saturation(string label, bit target);
    longint start_flits;
    longint end_flits;
    longint start_cycle;
    real    percent;
    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    for (int d = 0; d < cfg.num_ports; d++) env.gen_dst_ids.push_back(d);
    env.gen_rate = 100;
    env.gen_max_queue = 24;
    env.gen_ordered_pct = 0;
    env.gen_poison_pct = 0;
    env.gen_on = 1'b1;
    // Caching reads and eviction completions wait for the sweep after
    // reset, so the window opens once it is over
    if (cfg.filter_present) wait_init_done();
    wait_cycles(500);
    start_flits = 0;
    for (int p = 0; p < cfg.num_ports; p++) start_flits += env.port[p].rcvd_flits;
    start_cycle = env.cycle;
    wait_cycles(3000);
    end_flits = 0;
    for (int p = 0; p < cfg.num_ports; p++) end_flits += env.port[p].rcvd_flits;
    percent = 100.0 * real'(end_flits - start_flits) / real'((env.cycle - start_cycle) * cfg.num_ports);
    if (target) begin
      perf_row("Accepted load, uniform random unicast, four classes, sinks always ready",
               $sformatf("%0.1f%%", percent), "at least 80%");
      if (percent < 80.0) csw_log::error($sformatf("saturation throughput %0.1f%%, target at least 80%%", percent));
    end else begin
      perf_row($sformatf("Accepted load, %s", label), $sformatf("%0.1f%%", percent), "none set");
    end
    end_checks();
  endtask

  `include "csw_tests_order.svh"
  `include "csw_tests_egress.svh"
  `include "csw_tests_weights.svh"
  `include "csw_tests_weights_random.svh"
  `include "csw_tests_weights_large.svh"
  `include "csw_tests_stall.svh"

  task run_test(string name);
    case (name)
      "smoke":           test_smoke();
      "reset_start":     test_smoke();
      "reg_access":      test_reg_access();
      "sweep":           test_sweep();
      "multiflit":       test_multiflit();
      "back_to_back":    test_back_to_back();
      "random":          test_random();
      "random_heavy":    test_random_heavy();
      "credit_spend":    test_credit_spend();
      "credit_relink":   test_credit_relink();
      "route_update":    test_route_update();
      "err_unroutable":  test_err_unroutable();
      "err_poison":      test_err_poison();
      "err_timeout":     test_err_timeout();
      "err_no_credit":   test_err_no_credit();
      "err_overflow":    test_err_overflow();
      "err_capture":     test_err_capture();
      "err_malformed":   test_err_malformed();
      "devices":         test_devices();
      "reset_mid":       test_reset_mid();
      "reset_first":     test_reset_first();
      "link_reset":      test_link_reset();
      "link_stagger":    test_link_stagger();
      "link_cut_queued": test_link_cut_queued();
      "reset_between_edges": test_reset_between_edges();
      "link_drop_between_edges": test_link_drop_between_edges();
      "contiguity":      test_contiguity();
      "perf_latency":    test_perf_latency();
      "perf_throughput": test_perf_throughput();
      "perf_throughput_single": test_perf_throughput_single();
      "order_pin":       test_order_pin();
      "order_credit_stall": test_order_credit_stall();
      "order_class_stall": test_order_class_stall();
      "route_write_burst": test_route_write_burst();
      "order_full":      test_order_full();
      "order_timeout":   test_order_timeout();
      "order_link_cut":  test_order_link_cut();
      "order_reset":     test_order_reset();
      "order_random":    test_order_random();
      "order_held_read": test_order_held_read();
      "order_partial_wait": test_order_partial_wait();
      "order_partial_header": test_order_partial_header();
      "protected_pool":  test_protected_pool();
      "protected_pool_stall": test_protected_pool(4);
      "timeout_read_ahead": test_timeout_read_ahead();
      "route_reset":     test_route_reset();
      "voq_stream":      test_voq_stream();
      "stall_slow_partner": test_stall_slow_partner();
      "egr_credit_edge": test_egr_credit_edge();
      "stall_live_partner": test_stall_live_partner();
      "stall_many_ports": test_stall_many_ports();
      "stall_response_room": test_stall_response_room();
      "stall_mixed_classes": test_stall_mixed_classes();
      "stall_bit_cycle": test_stall_bit_cycle();
      "egr_class_weights": test_egr_class_weights();
      "fab_class_weights": test_fab_class_weights();
      "class_weights_random": test_class_weights_random();
      "class_weights_large": test_class_weights_large();
      "class_weights_aged": test_class_weights_aged();
      "class_weights_aged_low": test_class_weights_aged_low();
      "coh_rsp_backpressure": test_coh_rsp_backpressure();
      default: begin
        bit found;
        run_coh_test(name, found);
        if (!found) csw_log::error($sformatf("no test named %s", name));
      end
    endcase
  endtask
endclass
