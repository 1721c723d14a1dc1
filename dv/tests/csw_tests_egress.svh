// Egress tests at the credit edge, against full response queues and with
// the credit stall of live and dead partners, included in the csw_tests class

  // Credit edge: rounds of traffic from several ports to one port whose
  // partner works with a few shared credits and returns each credit 1 to 4
  // cycles after its flit
  localparam int EDGE_ROUNDS = 8;
  localparam int EDGE_BURST = 200;
  localparam int EDGE_SOURCES = 6;
  localparam int EDGE_RATE = 12;
  localparam int EDGE_CRD_TICKS = 64;
  localparam int EDGE_MIN_FLITS = 100;

  function csw_msg edge_msg(int target);
    int     cls = env.rng.below(NUM_CLASSES);
    csw_msg m = env.make_msg(env.random_op(cls), target);
    m.hdr.poison = 1'b0;
    if ((cls == CLS_REQ || cls == CLS_DAT) && env.rng.chance(40)) begin
      m.hdr.ordered = 1'b1;
      m.hdr.domain = env.rng.below(4);
    end
    env.rebuild(m);
    return m;
  endfunction

  task wait_sources_done(int sources[$], int limit, string what);
    int waited = 0;
    bit busy;
    do begin
      busy = env.model.outstanding() != 0;
      foreach (sources[i]) if (!env.port[sources[i]].idle()) busy = 1'b1;
      if (!busy) break;
      wait_cycles(1);
      waited++;
    end while (waited < limit && !env.hung);
    if (busy) csw_log::error($sformatf("%s: %0d messages still owed after %0d cycles", what,
                                       env.model.outstanding(), limit));
  endtask

  task test_egr_credit_edge();
    int     target = cfg.num_ports - 1;
    int     sources[$];
    longint flits_before;
    longint sent = 0;

    start_switch();
    if (cfg.filter_present) wait_init_done();
    set_sinks(2, 2);
    env.port[target].sink_lat_min = 0;
    env.port[target].sink_lat_max = 0;
    env.port[target].ret_lat_min = 0;
    env.port[target].ret_lat_max = 3;
    apb_write(env.reg_crd_timeout, EDGE_CRD_TICKS);
    for (int p = 0; p < target && sources.size() < EDGE_SOURCES; p++) sources.push_back(p);
    env.port[target].clear_quiet(env.cycle);
    flits_before = env.port[target].rcvd_flits;

    // Each round keeps 5 to 10 shared credits in circulation, at least one
    // of them general so that requests can move, and the partner keeps
    // back the dedicated credits of some classes, whose flits then take
    // shared credit too. A data message of four payload flits still fits.
    for (int round = 0; round < EDGE_ROUNDS; round++) begin
      int in_gen = env.rng.range(1, 4);
      int in_prot = env.rng.range(MAX_MSG_FLITS - in_gen, 10 - in_gen);
      bit [NUM_CLASSES-1:0] ded_kept;
      longint edge_before = env.port[target].edge_flits;
      for (int c = 0; c < NUM_CLASSES; c++) ded_kept[c] = env.rng.chance(35);
      env.port[target].crd_keep_prot = cfg.prot_credits - in_prot;
      env.port[target].crd_keep_gen = cfg.gen_credits - in_gen;
      for (int c = 0; c < NUM_CLASSES; c++) env.port[target].crd_hold_cls[c] = ded_kept[c];
      for (int c = 0; c < EDGE_BURST; c++) begin
        foreach (sources[i]) begin
          if (env.port[sources[i]].queued() >= 4 || !env.rng.chance(EDGE_RATE)) continue;
          env.port[sources[i]].send(edge_msg(target));
          sent++;
        end
        wait_cycles(1);
      end
      wait_sources_done(sources, 5000, $sformatf("credit edge round %0d", round));
      $display("EDGE round %0d: %0d protected and %0d general credits in use, dedicated credits of classes %b kept back, %0d flits spent a credit in its first cycle",
               round, in_prot, in_gen, ded_kept, env.port[target].edge_flits - edge_before);
      for (int c = 0; c < NUM_CLASSES; c++) env.port[target].crd_hold_cls[c] = 1'b0;
      apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED with a partner that returns credit at once");
    end
    env.port[target].crd_keep_prot = 0;
    env.port[target].crd_keep_gen = 0;

    $display("EDGE build %s: %0d messages sent, %0d flits on tx %0d, %0d flits spent a credit in the first cycle it could be spent, %0d headers started on exactly the credit they and the open messages needed",
             cfg.name, sent, env.port[target].rcvd_flits - flits_before, target,
             env.port[target].edge_flits, env.port[target].tight_starts);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("EDGE class %0d: longest time without a flit of it or a credit naming it on port %0d: %0d cycles (CRD_TIMEOUT %0d ticks)",
               c, target, env.port[target].longest_quiet(c, env.cycle), EDGE_CRD_TICKS);
    end
    if (env.port[target].edge_flits < EDGE_MIN_FLITS) begin
      csw_log::error($sformatf("only %0d flits spent a credit in the first cycle it could be spent, expected %0d or more",
                               env.port[target].edge_flits, EDGE_MIN_FLITS));
    end
    end_checks();
  endtask

  // Full response queues: rounds in which the partner of a home's port
  // keeps back its response credit and both shared pools for a window
  // shorter than CRD_TIMEOUT, while caching reads of several agents make
  // filtered responses of the slices and snoop answers for that home
  localparam int RSPQ_CRD_TICKS = 16;
  localparam int RSPQ_ROUNDS = 3;
  localparam int RSPQ_READS = 6;

  // Home snoops of a home since a cycle whose RSP_FLT has not yet arrived
  function int flt_waiting(int node, longint since);
    int count = 0;
    foreach (env.coh.snoops[i]) begin
      csw_coh_snoop s = env.coh.snoops[i];
      if (int'(s.hdr.src_id) == node && s.cycle >= since && !s.flt_seen) count++;
    end
    return count;
  endfunction

  task test_coh_rsp_backpressure();
    csw_coh_home       h;
    int                hp;
    int                alias_node;
    int                feeder;
    int                owner[$];
    logic [ADDR_W-1:0] lines[$];

    coh_build(2);
    coh_start();
    h = home[0];
    hp = h.ports[0];
    alias_node = hp + cfg.num_ports;
    feeder = io[0].ports[0];
    apb_write(env.reg_crd_timeout, RSPQ_CRD_TICKS);
    foreach (agent[a]) agent[a].max_outstanding = 2 * RSPQ_READS;
    // In MIN8 the reads reach the home on the same port, on its dedicated
    // request credit alone, so that partner returns credit at once
    env.port[hp].sink_lat_max = 0;
    env.port[hp].ret_lat_max = 1;

    for (int round = 0; round < RSPQ_ROUNDS; round++) begin
      // The longest window ends 60 cycles before the earliest firing of a
      // timer that restarted with the last response flit before it
      int          window = RSPQ_CRD_TICKS * TICK_CYCLES - 60 - 40 * (RSPQ_ROUNDS - 1 - round);
      int          burst;
      int          left;
      int          waited;
      int          waiting;
      longint      start;
      longint      rsp_before;

      // Lines of the home, one a set, each read first by the next agent so
      // that the read of the window is snooped to it
      lines.delete();
      owner.delete();
      foreach (agent[a]) begin
        for (int k = 0; k < RSPQ_READS; k++) begin
          logic [ADDR_W-1:0] x = line_addr(k % NUM_SLICES, 80 + a * RSPQ_READS + k, 20 + round);
          env.coh.home_map[x] = h.node;
          lines.push_back(x);
          owner.push_back(a);
        end
      end
      foreach (lines[i]) agent[(owner[i] + 1) % agent.size()].request(OP_RD_SHARED, lines[i]);
      coh_drain();

      // The partner keeps back every credit that a response could take.
      // Responses to a second node of the port use up the shared credit
      // the switch still holds, and the home is taken off the port
      // meanwhile, since they are not for it. The switch may queue them
      // all on one VC, so as many credits as there are response VCs may be
      // left.
      env.port[hp].crd_hold_cls[CLS_RSP] = 1'b1;
      env.port[hp].crd_hold_shared = 1'b1;
      wait_cycles(4);
      burst = env.port[hp].sw_prot + env.port[hp].sw_gen;
      env.port_dev[hp] = null;
      rsp_before = env.port[hp].rcvd_cls_flits[CLS_RSP];
      for (int i = 0; i < burst; i++) env.port[feeder].send(plain_msg(OP_RSP_I, alias_node));
      waited = 0;
      while (env.port[hp].rcvd_cls_flits[CLS_RSP] < rsp_before + burst && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      wait_cycles(4);
      env.port_dev[hp] = h;
      left = env.port[hp].sw_prot + env.port[hp].sw_gen;
      for (int v = 0; v < cfg.vcs_per_class; v++) left += env.port[hp].sw_ded[cfg.gvc(CLS_RSP, v)];
      if (env.port[hp].rcvd_cls_flits[CLS_RSP] != rsp_before + burst || left > cfg.vcs_per_class) begin
        csw_log::error($sformatf("round %0d: port %0d took %0d of %0d responses and the switch still holds %0d credits a response could take",
                                 round, hp, env.port[hp].rcvd_cls_flits[CLS_RSP] - rsp_before,
                                 burst, left));
        return;
      end

      // Caching reads of the home from every agent, half of them for
      // ownership, while no response can leave on its port
      start = env.cycle;
      rsp_before = env.port[hp].rcvd_cls_flits[CLS_RSP];
      foreach (lines[i]) agent[owner[i]].request((i % 2) ? OP_RD_OWN : OP_RD_SHARED, lines[i]);
      wait_cycles(window);
      waiting = flt_waiting(h.node, start);
      $display("RSPQ round %0d: %0d filtered responses for port %0d waited after a window of %0d cycles, in which %0d response flits left on it (%0d credits that a response could take were left)",
               round, waiting, hp, window, env.port[hp].rcvd_cls_flits[CLS_RSP] - rsp_before, left);
      if (waiting <= 2 * NUM_SLICES) begin
        csw_log::error($sformatf("round %0d: only %0d filtered responses waited for port %0d, no more than its response queues hold",
                                 round, waiting, hp));
      end
      apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED at the end of a window shorter than CRD_TIMEOUT");

      // Credit back: every read completes and every home snoop is covered
      env.port[hp].crd_hold_cls[CLS_RSP] = 1'b0;
      env.port[hp].crd_hold_shared = 1'b0;
      coh_drain();
      foreach (lines[i]) begin
        if (!agent[owner[i]].holds(lines[i])) begin
          csw_log::error($sformatf("round %0d: %s holds line %0h in %s after the drain", round,
                                   agent[owner[i]].name, lines[i],
                                   agent[owner[i]].state_of(lines[i]).name()));
        end
      end
      if (flt_waiting(h.node, start) != 0) begin
        csw_log::error($sformatf("round %0d: %0d filtered responses for port %0d never arrived",
                                 round, flt_waiting(h.node, start), hp));
      end
    end
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the windows");
    coh_end();
  endtask

  // Credit stall of a live partner: one that returns every credit 60 to
  // 90 cycles after its flit, while single-flit requests, snoops and
  // responses from four ports and data messages of one to four payload
  // flits from a fifth compete for the shared credit. No class may stall.
  // Then a partner that returns the dedicated credits of the other classes
  // and no credit naming the data class: its data class alone must stall.
  localparam int LIVE_CRD_TICKS = 4;
  localparam int LIVE_RUN = 3000;
  localparam int LIVE_RET_MIN = 60;
  localparam int LIVE_RET_MAX = 90;
  localparam int LIVE_POLL = 16;

  int live_single_ops[3] = '{OP_RD_CUR, OP_SNP_CUR, OP_RSP_I};

  // CRD_STALLED read without stopping the traffic
  csw_apb_req live_poll_req;
  longint     live_seen_at;

  function void live_poll(int port);
    if (live_poll_req != null && live_poll_req.done) begin
      if (live_poll_req.rdata[port] && live_seen_at < 0) live_seen_at = env.cycle;
      live_poll_req = null;
    end
    if (live_poll_req == null && env.cycle % LIVE_POLL == 0) begin
      live_poll_req = env.apb.push(1'b0, env.reg_crd_stalled, '0);
    end
  endfunction

  task live_wait_poll();
    while (live_poll_req != null && !live_poll_req.done) wait_cycles(1);
    live_poll_req = null;
  endtask

  function void live_traffic(int slow, int data_port, int single_max, int data_every);
    for (int p = 0; p < 4; p++) begin
      if (env.port[p].queued() < single_max) begin
        env.port[p].send(plain_msg(live_single_ops[(env.cycle + p) % 3], slow));
      end
    end
    if (env.cycle % data_every == 0 && env.port[data_port].queued() < 4) begin
      int len = 1 + (env.cycle / data_every) % MAX_PAYLOAD_FLITS;
      env.port[data_port].send(plain_msg((len % 2) ? OP_CMP_DATA : OP_WR_POSTED, slow, len));
    end
  endfunction

  // Capture of the first error, for the report of an unexpected stall
  task show_capture(string what);
    logic [31:0] info;
    apb_read(env.reg_err_cap_info, info);
    $display("%s: capture valid %0d type %0d port %0d tx %0d class %0d", what,
             csw_cap_info_valid(info), csw_cap_info_type(info), csw_cap_info_port(info),
             csw_cap_info_tx(info), csw_cap_info_class(info));
  endtask

  task test_stall_live_partner();
    int          slow = cfg.num_ports - 1;
    int          data_port = 4;
    int          limit;
    longint      start;
    longint      data_before;
    longint      other_before;
    longint      quiet_since;
    csw_msg      data[$];
    csw_msg      after[$];
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    start_switch();
    if (cfg.filter_present) wait_init_done();
    set_sinks(0, 0);
    env.port[slow].ret_lat_min = LIVE_RET_MIN;
    env.port[slow].ret_lat_max = LIVE_RET_MAX;
    apb_write(env.reg_crd_timeout, LIVE_CRD_TICKS);
    apb_write(env.reg_err_cap_info, 32'h8000_0000);

    // A partner that returns credit steadily but late
    env.port[slow].clear_quiet(env.cycle);
    live_seen_at = -1;
    start = env.cycle;
    data_before = env.port[slow].rcvd_cls_flits[CLS_DAT];
    while (env.cycle < start + LIVE_RUN && live_seen_at < 0) begin
      live_traffic(slow, data_port, 4, 40);
      live_poll(slow);
      wait_cycles(1);
    end
    live_wait_poll();
    $display("LIVE build %s: %0d cycles with the slow partner, %0d data flits and %0d flits of other classes on port %0d",
             cfg.name, env.cycle - start, env.port[slow].rcvd_cls_flits[CLS_DAT] - data_before,
             env.port[slow].rcvd_flits - env.port[slow].rcvd_cls_flits[CLS_DAT], slow);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("LIVE class %0d: longest time without a flit of it or a credit naming it on port %0d: %0d cycles",
               c, slow, env.port[slow].longest_quiet(c, env.cycle));
    end
    if (live_seen_at >= 0) begin
      csw_log::error($sformatf("CRD_STALLED bit %0d read set in cycle %0d, %0d cycles into traffic to a partner that returns every credit within %0d cycles",
                               slow, live_seen_at, live_seen_at - start, LIVE_RET_MAX + 1));
      show_capture("LIVE stall of a live partner");
      // Let the stall end, so that the dead partner below starts afresh.
      // What the stall discarded is taken as discarded and the error log
      // cleared in both the switch and the model.
      env.model.arm_stall(slow);
      wait_cycles(200);
      env.port[slow].partner_down_left = 12;
      wait_cycles(3);
      env.model.disarm_stall(slow);
      drain();
      env.model.settle(env.cycle);
      apb_write(env.reg_err_status, 32'hFFFF_FFFF);
      apb_write(env.reg_err_cap_info, 32'h8000_0000);
      for (int t = 0; t < NUM_ERR_TYPES; t++) apb_write(env.reg_err_count[t], 32'h0);
    end else begin
      drain();
    end
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the slow partner");

    // A partner that keeps the dedicated credits of the data VCs and both
    // shared pools, and returns the dedicated credits of the other classes
    // promptly. Data takes the shared credit the switch still holds, then
    // waits, and the data timer fires.
    env.port[slow].ret_lat_min = 0;
    env.port[slow].ret_lat_max = 6;
    apb_write(env.reg_err_cap_info, 32'h8000_0000);
    env.model.arm_stall(slow, NUM_CLASSES'(1) << CLS_DAT);
    env.port[slow].crd_hold_cls[CLS_DAT] = 1'b1;
    env.port[slow].crd_hold_shared = 1'b1;
    live_seen_at = -1;
    start = env.cycle;
    limit = 8 * (cfg.prot_credits + cfg.gen_credits) + (LIVE_CRD_TICKS + 2) * TICK_CYCLES + 2000;
    while (env.cycle < start + limit && live_seen_at < 0) begin
      live_traffic(slow, data_port, 1, 16);
      live_poll(slow);
      wait_cycles(1);
    end
    live_wait_poll();
    quiet_since = env.port[slow].quiet_from[CLS_DAT];
    if (live_seen_at < 0) begin
      csw_log::error($sformatf("CRD_STALLED bit %0d not set %0d cycles after its partner stopped returning data credit; last data flit or credit naming data in cycle %0d, the switch holds %0d protected and %0d general credits",
                               slow, env.cycle - start, quiet_since, env.port[slow].sw_prot,
                               env.port[slow].sw_gen));
      env.port[slow].crd_hold_cls[CLS_DAT] = 1'b0;
      env.port[slow].crd_hold_shared = 1'b0;
      return;
    end
    $display("LIVE dead data class: CRD_STALLED bit %0d read set in cycle %0d, %0d cycles after the last data flit or credit naming data",
             slow, live_seen_at, live_seen_at - quiet_since);
    // The timer fires no earlier than CRD_TIMEOUT ticks after its last
    // restart, and the class stalls two cycles after that
    if (live_seen_at < quiet_since + LIVE_CRD_TICKS * TICK_CYCLES) begin
      csw_log::error($sformatf("data class of port %0d stalled by cycle %0d, %0d cycles after a data flit or a credit naming data, before CRD_TIMEOUT (%0d ticks)",
                               slow, live_seen_at, live_seen_at - quiet_since, LIVE_CRD_TICKS));
    end
    expect_stall_capture(slow, CLS_DAT, "data credit withheld");
    env.model.log_stall(slow, CLS_DAT, env.cycle);

    // Requests, snoops and responses keep leaving on the port and no data
    // flit does, for many timeouts
    data_before = env.port[slow].rcvd_cls_flits[CLS_DAT];
    other_before = env.port[slow].rcvd_flits - data_before;
    for (int c = 0; c < 10 * LIVE_CRD_TICKS * TICK_CYCLES; c++) begin
      live_traffic(slow, data_port, 1, 16);
      wait_cycles(1);
    end
    apb_expect(env.reg_crd_stalled, 32'h1 << slow, 32'hFFFF_FFFF, "CRD_STALLED while the data class is stalled");
    if (env.port[slow].rcvd_cls_flits[CLS_DAT] != data_before) begin
      csw_log::error($sformatf("%0d data flits left on port %0d while its data class was stalled",
                               env.port[slow].rcvd_cls_flits[CLS_DAT] - data_before, slow));
    end
    if (env.port[slow].rcvd_flits - env.port[slow].rcvd_cls_flits[CLS_DAT] - other_before <
        2 * LIVE_CRD_TICKS * TICK_CYCLES / 10) begin
      csw_log::error($sformatf("only %0d flits of other classes left on port %0d while its data class was stalled",
                               env.port[slow].rcvd_flits - env.port[slow].rcvd_cls_flits[CLS_DAT] - other_before,
                               slow));
    end
    $display("LIVE dead data class: %0d flits of other classes left on port %0d in %0d cycles after the stall, no data",
             env.port[slow].rcvd_flits - env.port[slow].rcvd_cls_flits[CLS_DAT] - other_before,
             slow, 10 * LIVE_CRD_TICKS * TICK_CYCLES);

    // The discards take one flit every 8 cycles, then the partner retrains
    // its link, which ends the stall, and data is delivered again
    wait_cycles(STALL_DISCARD_CYCLES * 8 * MAX_MSG_FLITS + 200);
    env.port[slow].crd_hold_cls[CLS_DAT] = 1'b0;
    env.port[slow].crd_hold_shared = 1'b0;
    env.port[slow].partner_down_left = 12;
    wait_cycles(3);
    env.model.disarm_stall(slow);
    wait_cycles(40);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the link retrained");
    for (int i = 0; i < 4; i++) begin
      csw_msg m = plain_msg(OP_CMP_DATA, slow, 1 + i);
      env.port[data_port].send(m);
      after.push_back(m);
    end
    drain();
    foreach (after[i]) expect_port(after[i], slow, "data after the link retrained");
    end_checks();
  endtask

  // Class weights on a congested egress: four ports each offer one class to
  // one egress at the full rx rate, and the tx shares in flits must follow
  // CLASS_WEIGHT (interface specification, Egress arbitration)
  localparam int WEIGHT_SETTLE = 300;
  localparam int WEIGHT_WINDOW = 2500;
  localparam int WEIGHT_QUEUE = 4;

  // Allowed distance of a class's share from its weight over the sum, in
  // percentage points (interface specification, Egress arbitration).
  // Deficit round robin in flits keeps a class that always has a message
  // waiting within about one round (the sum of the weights, 10 to 16 flits
  // here) and one message (2 flits) of its weighted count over any window,
  // under one point at 2,500 cycles.
  localparam real WEIGHT_TOLERANCE = 2.0;

  logic [31:0] weight_values[3] = '{32'h0403_0201, 32'h0001_0108, 32'h0404_0404};
  int          weight_ops[NUM_CLASSES] = '{OP_RD_CUR, OP_SNP_INV, OP_RSP_S, OP_WR_POSTED};
  int          weight_sources[NUM_CLASSES][$];
  int          weight_target;
  int          weight_dst_id;
  int          weight_queue = WEIGHT_QUEUE;

  // Keep every source's rx busy: single flits, and data of one payload flit
  function void weight_feed();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < weight_sources[c].size(); i++) begin
        int src = weight_sources[c][i];
        if (env.port[src].queued() >= weight_queue) continue;
        env.port[src].send(plain_msg(weight_ops[c], weight_dst_id, (c == CLS_DAT) ? 1 : 0));
      end
    end
  endfunction

  task weight_cycles(int n);
    repeat (n) begin
      weight_feed();
      wait_cycles(1);
    end
  endtask

  task test_egr_class_weights();
    longint start_count[NUM_CLASSES];
    int     worst_setting = -1;
    real    worst = 0.0;

    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    weight_target = cfg.num_ports - 1;
    weight_dst_id = weight_target;
    weight_queue = WEIGHT_QUEUE;
    // Sources spread over the port groups, so that in the multistage
    // fabric they enter through different first-stage elements
    for (int c = 0; c < NUM_CLASSES; c++) begin
      weight_sources[c].delete();
      weight_sources[c].push_back(c * cfg.num_ports / NUM_CLASSES);
    end

    foreach (weight_values[s]) begin
      csw_apb_req write = env.apb.push(1'b1, env.reg_class_weight, weight_values[s]);
      int         weight[NUM_CLASSES];
      int         sum = 0;
      longint     total = 0;
      longint     count[NUM_CLASSES];
      string      line = "";

      while (!write.done && !env.hung) weight_cycles(1);
      weight_cycles(WEIGHT_SETTLE);
      for (int c = 0; c < NUM_CLASSES; c++) start_count[c] = env.port[weight_target].rcvd_cls_flits[c];
      weight_cycles(WEIGHT_WINDOW);

      // A weight of 0 acts as 1
      for (int c = 0; c < NUM_CLASSES; c++) begin
        weight[c] = int'(weight_values[s][8*c+:8]);
        if (weight[c] == 0) weight[c] = 1;
        sum += weight[c];
        count[c] = env.port[weight_target].rcvd_cls_flits[c] - start_count[c];
        total += count[c];
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        real share = (total == 0) ? 0.0 : 100.0 * real'(count[c]) / real'(total);
        real want = 100.0 * real'(weight[c]) / real'(sum);
        real off = (share > want) ? share - want : want - share;
        line = {line, $sformatf(" class %0d %0d flits %0.1f%% (weight %0d, %0.1f%%)", c, count[c],
                                share, weight[c], want)};
        if (off > worst) begin
          worst = off;
          worst_setting = s;
        end
        if (off > WEIGHT_TOLERANCE) begin
          csw_log::error($sformatf("CLASS_WEIGHT %08h: class %0d took %0.1f%% of the %0d flits on tx %0d in cycles %0d to %0d, expected %0.1f%% within %0.1f points",
                                   weight_values[s], c, share, total, weight_target,
                                   env.cycle - WEIGHT_WINDOW, env.cycle, want, WEIGHT_TOLERANCE));
        end
      end
      $display("WEIGHTS build %s CLASS_WEIGHT %08h, %0d flits on tx %0d in %0d cycles:%s",
               cfg.name, weight_values[s], total, weight_target, WEIGHT_WINDOW, line);
    end
    $display("WEIGHTS build %s: largest distance from the weighted share %0.1f points (CLASS_WEIGHT %08h), tolerance %0.1f",
             cfg.name, worst, worst_setting < 0 ? 0 : weight_values[worst_setting],
             WEIGHT_TOLERANCE);
    end_checks();
  endtask
