// Ordering-domain and protected-pool tests, included in the csw_tests class

  function csw_msg plain_msg(int op, int dst, int len = -1);
    csw_msg m = env.make_msg(op, dst, len);
    m.hdr.poison = 1'b0;
    env.rebuild(m);
    return m;
  endfunction

  function csw_msg ordered_msg(int op, int dst, int domain, int len = -1);
    csw_msg m = env.make_msg(op, dst, len);
    m.hdr.ordered = 1'b1;
    m.hdr.domain = domain;
    m.hdr.poison = 1'b0;
    env.rebuild(m);
    return m;
  endfunction

  function void expect_done(csw_msg m, string what);
    if (m.grp == null || !m.grp.done) begin
      csw_log::error($sformatf("%s: tag %0d from port %0d not delivered yet: %s", what, m.tag,
                               m.src_port, hdr_str(m.hdr)));
    end
  endfunction

  function void expect_waiting(csw_msg m, string what);
    if (m.grp != null && m.grp.done) begin
      csw_log::error($sformatf("%s: tag %0d from port %0d already left on port %0d: %s", what,
                               m.tag, m.src_port, m.grp.deliver_port, hdr_str(m.hdr)));
    end
  endfunction

  function void expect_port(csw_msg m, int port, string what);
    if (m.grp == null || !m.grp.done || m.grp.deliver_port != port) begin
      csw_log::error($sformatf("%s: tag %0d from port %0d left on port %0d, expected port %0d: %s",
                               what, m.tag, m.src_port,
                               (m.grp == null || !m.grp.done) ? -1 : m.grp.deliver_port, port,
                               hdr_str(m.hdr)));
    end
  endfunction

  task wait_header(csw_msg m, int limit = 1000);
    int waited = 0;
    while (m.hdr_cycle < 0 && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
    if (m.hdr_cycle < 0) csw_log::error($sformatf("tag %0d not sent after %0d cycles", m.tag, limit));
  endtask

  task wait_done(csw_msg m, int limit = 1000);
    int waited = 0;
    while ((m.grp == null || !m.grp.done) && waited < limit) begin
      wait_cycles(1);
      waited++;
    end
  endtask

  // Single-flit responses from one port take the tx credits of another,
  // and with more of them its egress buffer too
  task use_tx_credits(int from, int port, int count = 70);
    for (int i = 0; i < count; i++) env.port[from].send(plain_msg(env.random_op(CLS_RSP), port));
    wait_cycles(count + 30);
  endtask

  // Messages from one port to a blocked one until that port's rx stops
  // taking them, so every buffer on the way to the blocked port is full
  task fill_path(int from, int port, int cls = CLS_RSP);
    longint last = env.port[from].sent_flits;
    int     still = 0;
    for (int c = 0; c < 5000 && still < 100; c++) begin
      while (env.port[from].queued() < 8) begin
        env.port[from].send(plain_msg(cls == CLS_REQ ? OP_RD_CUR : env.random_op(cls), port));
      end
      wait_cycles(1);
      if (env.port[from].sent_flits != last) begin
        last = env.port[from].sent_flits;
        still = 0;
      end else begin
        still++;
      end
    end
    if (still < 100) csw_log::error($sformatf("port %0d rx still took flits after 5000 cycles", from));
  endtask

  // After use_tx_credits, one request on each VC takes the dedicated
  // credits that the responses left, so that no request can leave on the
  // port. They are ordered, because an unordered message may leave on any
  // VC of its class, and they open domains 0 and up of their rx port. The
  // data VCs keep their credits, which no data message fits into.
  task use_dedicated_credits(int from, int port);
    for (int v = 0; v < cfg.vcs_per_class; v++) env.port[from].send(ordered_msg(OP_RD_CUR, port, v));
    wait_cycles(30);
  endtask

  function bit tx_partial(int port);
    for (int v = 0; v < cfg.num_vcs; v++) if (env.port[port].asm_flit[v].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  function bit tx_partial_class(int port, int cls);
    for (int v = 0; v < cfg.vcs_per_class; v++) begin
      if (env.port[port].asm_flit[cfg.gvc(cls, v)].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Two route-table writes hit a request domain and a data domain that are
  // pinned, with their messages spread among other traffic in the ingress
  task test_order_pin();
    int     src = 1;
    int     node = 5;
    int     first = 5;
    int     second = 6;
    int     third = 7;
    csw_msg m;
    csw_msg pinned[$];
    csw_msg fresh[$];
    csw_msg moved[$];

    start_switch();
    set_sinks(4, 4);
    env.port[first].sink_blocked = 1'b1;
    use_tx_credits(2, first);

    for (int i = 0; i < 6; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      pinned.push_back(m);
      env.port[src].send(plain_msg(OP_RD_CUR, 3));
      env.port[src].send(plain_msg(OP_SNP_CUR, node));
      m = ordered_msg(OP_WR_POSTED, node, 3, 1 + i % MAX_PAYLOAD_FLITS);
      env.port[src].send(m);
      pinned.push_back(m);
      env.port[src].send(plain_msg(OP_CMP_DATA, 0, 2));
    end
    wait_cycles(60);
    expect_waiting(pinned[pinned.size()-1], "data domain behind a blocked egress");
    expect_waiting(pinned[pinned.size()-2], "request domain behind a blocked egress");

    // First write: the entry no longer names the pinned egress
    apb_write(env.reg_route[node], route_value(second, first, 0, 0, 4'b0001));
    for (int i = 0; i < 4; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      pinned.push_back(m);
      m = ordered_msg(OP_WR_POSTED, node, 3, 1 + i);
      env.port[src].send(m);
      pinned.push_back(m);
      env.port[src].send(plain_msg(OP_RSP_I, 2));
    end

    // Domains that are not in flight take the new entry at once
    for (int i = 0; i < 3; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 6);
      env.port[src].send(m);
      fresh.push_back(m);
      m = ordered_msg(OP_WR_POSTED, node, 4, 2);
      env.port[src].send(m);
      fresh.push_back(m);
    end
    wait_cycles(100);
    foreach (fresh[i]) expect_port(fresh[i], second, "domain not in flight after a route write");

    // Second write while the first pin still holds
    apb_write(env.reg_route[node], route_value(third, 0, 0, 0, 4'b0001));
    for (int i = 0; i < 3; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      pinned.push_back(m);
      m = ordered_msg(OP_WR_POSTED, node, 3, 4);
      env.port[src].send(m);
      pinned.push_back(m);
    end
    wait_cycles(40);
    expect_waiting(pinned[pinned.size()-1], "data domain behind a blocked egress");
    expect_waiting(pinned[pinned.size()-2], "request domain behind a blocked egress");
    env.port[first].sink_blocked = 1'b0;
    drain();
    foreach (pinned[i]) expect_port(pinned[i], first, "pinned domain after two route writes");

    // Drained, so both domains follow the table again
    for (int i = 0; i < 3; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      moved.push_back(m);
      m = ordered_msg(OP_WR_POSTED, node, 3, 1);
      env.port[src].send(m);
      moved.push_back(m);
    end
    drain();
    foreach (moved[i]) expect_port(moved[i], third, "drained domain after route writes");
    end_checks();
  endtask

  // A link partner that stops returning credit in mid-traffic, with an
  // ordered request domain and an ordered data domain pinned to its port.
  // After CRD_TIMEOUT each class with something to send stalls on its own:
  // what waits for it is discarded and answered or logged, the pinned
  // domains drain and take the route table as it is then. Credits returned
  // while stalled change nothing for a stalled class, the others send with
  // them, and the port sends every class again once its link has retrained.
  localparam int STALL_DISCARD_CYCLES = 8;

  task test_order_credit_stall();
    int          src = 1;
    int          node = 5;
    int          stalled = 5;
    int          other = 6;
    int          timeout_ticks = 4;
    int          waited;
    int          owed_flits;
    int          answered;
    int          bound;
    longint      stall_at;
    longint      hold_at;
    longint      tx_before[NUM_CLASSES];
    longint      tx_after[NUM_CLASSES];
    int          discards[NUM_CLASSES];
    int          stalled_classes;
    logic [31:0] value;
    csw_msg      m;
    csw_msg      pinned[$];
    csw_msg      moved[$];
    csw_msg      after[$];
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    start_switch();
    set_sinks(2, 2);
    apb_write(env.reg_crd_timeout, timeout_ticks);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED before the stall");

    // Background traffic between all ports, the stalled one included
    for (int d = 0; d < cfg.num_ports; d++) env.gen_dst_ids.push_back(d);
    env.gen_rate = 20;
    env.gen_ordered_pct = 20;
    env.gen_domains = 2;
    env.gen_poison_pct = 0;
    env.gen_on = 1'b1;
    wait_cycles(200);

    // The partner stops returning credit while domains 5 and 3 of port 1
    // are pinned to its port
    env.model.arm_stall(stalled);
    for (int c = 0; c < NUM_CLASSES; c++) env.port[stalled].crd_hold_cls[c] = 1'b1;
    env.port[stalled].crd_hold_shared = 1'b1;
    hold_at = env.cycle;
    use_tx_credits(2, stalled, 40);
    wait_cycles(40);
    for (int i = 0; i < 6; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      pinned.push_back(m);
      env.port[src].send(plain_msg(OP_RD_CUR, 3));
      m = ordered_msg(OP_WR_POSTED, node, 3, 1 + i % MAX_PAYLOAD_FLITS);
      env.port[src].send(m);
      pinned.push_back(m);
    end
    wait_cycles(30);
    apb_write(env.reg_route[node], route_value(other, 0, 0, 0, 4'b0001));

    // The first class to stall sets CRD_STALLED
    waited = 0;
    do begin
      apb_read(env.reg_crd_stalled, value);
      waited += 4;
    end while (!value[stalled] && waited < 2000 + 32 * timeout_ticks * TICK_CYCLES);
    if (!value[stalled]) begin
      int owed = 0;
      foreach (env.model.by_tag[tag]) begin
        csw_group g = env.model.by_tag[tag];
        if (g.armed && !g.done && g.stall_port == stalled) owed++;
      end
      csw_log::error($sformatf("CRD_STALLED bit %0d not set %0d cycles after its partner stopped returning credit; %0d flits received on its tx, the switch holds %0d protected and %0d general credits of it, %0d credits held back, %0d messages owed that may leave there",
                               stalled, waited, env.port[stalled].rcvd_flits, env.port[stalled].sw_prot,
                               env.port[stalled].sw_gen, env.port[stalled].crd_q.size(), owed));
      env.gen_on = 1'b0;
      return;
    end
    if (value != (32'h1 << stalled)) csw_log::error($sformatf("CRD_STALLED %08h, expected only bit %0d", value, stalled));
    stall_at = env.cycle;
    $display("ORDER credit stall: CRD_STALLED bit %0d read set %0d cycles after the route write, %0d after the credits stopped",
             stalled, waited, env.cycle - hold_at);

    // Credits returned now are dropped by a stalled class, which sends
    // nothing more, and spent by the classes that have not stalled. The
    // port discards at least one flit every 8 cycles, so the wait is
    // bounded by what may still leave on it.
    for (int c = 0; c < NUM_CLASSES; c++) tx_before[c] = env.port[stalled].rcvd_cls_flits[c];
    for (int c = 0; c < NUM_CLASSES; c++) env.port[stalled].crd_hold_cls[c] = 1'b0;
    env.port[stalled].crd_hold_shared = 1'b0;
    owed_flits = 0;
    foreach (env.model.by_tag[tag]) begin
      csw_group g = env.model.by_tag[tag];
      if (g.armed && !g.done && g.stall_port == stalled) owed_flits += g.msg.flit.size();
    end
    bound = STALL_DISCARD_CYCLES * owed_flits + 300;
    waited = 0;
    while (waited < bound) begin
      bit all_done = 1'b1;
      foreach (pinned[i]) begin
        if (pinned[i].side_cls == CLS_REQ && (pinned[i].grp == null || !pinned[i].grp.done)) all_done = 1'b0;
      end
      if (all_done) break;
      wait_cycles(10);
      waited += 10;
    end
    $display("ORDER credit stall: %0d flits may still leave on port %0d, pinned requests done after %0d cycles (bound %0d)",
             owed_flits, stalled, waited, bound);

    // The pinned domains drained by discards, so later messages of both
    // take the entry written meanwhile
    answered = 0;
    // A discarded data message leaves no trace, so only requests are seen
    foreach (pinned[i]) begin
      if (pinned[i].side_cls != CLS_REQ) continue;
      if (pinned[i].grp == null || !pinned[i].grp.done) begin
        csw_log::error($sformatf("pinned tag %0d still in the switch %0d cycles after the stall", pinned[i].tag, bound));
      end else if (pinned[i].grp.deliver_port == src) begin
        answered++;
      end
    end
    $display("ORDER credit stall: %0d of %0d pinned requests answered with an error response", answered,
             pinned.size() / 2);
    // Pinned requests that hold credit for their flits leave on tx before
    // any class stalls, and then the request class may not stall at all
    if (answered == 0) begin
      foreach (pinned[i]) begin
        if (pinned[i].side_cls == CLS_REQ && pinned[i].grp != null && pinned[i].grp.done &&
            pinned[i].grp.deliver_port != stalled) begin
          csw_log::error($sformatf("pinned tag %0d neither answered with an error response nor sent on port %0d",
                                   pinned[i].tag, stalled));
        end
      end
    end

    // The data domain stays pinned until its last queued message is gone,
    // and a discarded data message leaves no trace, so wait out the bound
    if (waited < bound) wait_cycles(bound - waited);
    for (int i = 0; i < 4; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      moved.push_back(m);
      m = ordered_msg(OP_WR_POSTED, node, 3, 2);
      env.port[src].send(m);
      moved.push_back(m);
    end
    waited = 0;
    while (waited < 1000) begin
      bit all_done = 1'b1;
      foreach (moved[i]) if (moved[i].grp == null || !moved[i].grp.done) all_done = 1'b0;
      if (all_done) break;
      wait_cycles(10);
      waited += 10;
    end
    foreach (moved[i]) expect_port(moved[i], other, "pinned domain after the stall discarded its messages");
    apb_expect(env.reg_crd_stalled, 32'h1 << stalled, 32'hFFFF_FFFF, "CRD_STALLED after credits came back");
    for (int c = 0; c < NUM_CLASSES; c++) tx_after[c] = env.port[stalled].rcvd_cls_flits[c];

    // The partner retrains its link, which ends the stall
    env.port[stalled].partner_down_left = 12;
    wait_cycles(3);
    env.model.disarm_stall(stalled);
    wait_cycles(40);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the link retrained");
    apb_write(env.reg_route[node], route_value(stalled, 0, 0, 0, 4'b0001));
    for (int i = 0; i < 4; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 1);
      env.port[src].send(m);
      after.push_back(m);
    end
    wait_cycles(500);
    env.gen_on = 1'b0;
    drain();
    foreach (after[i]) expect_port(after[i], stalled, "request to the port after its link retrained");

    // A class that discarded a message has stalled: it sent nothing once
    // credits came back, and logged its own stall event. Which classes had
    // something to send when their timers fired depends on the traffic.
    stalled_classes = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      discards[c] = env.model.stall_discards(stalled, c);
      $display("ORDER credit stall: class %0d of port %0d discarded %0d messages and sent %0d flits after credits came back",
               c, stalled, discards[c], tx_after[c] - tx_before[c]);
      if (discards[c] == 0) continue;
      stalled_classes++;
      env.model.log_stall(stalled, -1, stall_at);
      if (tx_after[c] != tx_before[c]) begin
        csw_log::error($sformatf("class %0d of port %0d sent %0d flits while stalled", c, stalled,
                                 tx_after[c] - tx_before[c]));
      end
    end
    if (stalled_classes == 0) csw_log::error($sformatf("no class of port %0d discarded a message", stalled));
    end_checks();
  endtask

  // A partner that stops taking requests, and so returns no request credit,
  // while it takes every other class and returns its credit. The request
  // class of its port times out and stalls alone: the ordering domain
  // pinned to it is answered with error responses and drains, the log
  // names the port and the request class, the other classes of the port
  // keep sending, and the rest of the switch keeps moving throughout.
  // The switch holds no credit that a request may spend on the port, as
  // its partner counts them
  function bit tx_request_credit_spent(int port);
    if (env.port[port].sw_gen != 0) return 1'b0;
    for (int v = 0; v < cfg.vcs_per_class; v++) begin
      if (env.port[port].sw_ded[cfg.gvc(CLS_REQ, v)] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task test_order_class_stall();
    int          src = 1;
    int          node = 5;
    int          stalled = 5;
    int          other = 6;
    int          feeder = 2;
    int          filler = 3;
    int          eater = 4;
    int          timeout_ticks = 4;
    // A second node on the port, whose entry the route write leaves alone
    int          alias_node = stalled + cfg.num_ports;
    int          waited;
    int          answered;
    int          bound;
    longint      hold_at;
    longint      seen_setup;
    longint      other_before;
    longint      tx_before;
    longint      live_before;
    longint      delivered_before;
    logic [31:0] value;
    csw_msg      m;
    csw_msg      pinned[$];
    csw_msg      beside[$];
    csw_msg      moved[$];
    csw_msg      after[$];
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    start_switch();
    set_sinks(2, 2);
    apb_write(env.reg_crd_timeout, timeout_ticks);

    // Background traffic among the other ports only, so that no rx buffer
    // but the filler's fills with requests for the stalled port
    for (int d = 0; d < cfg.num_ports; d++) if (d != stalled) env.gen_dst_ids.push_back(d);
    env.gen_rate = 20;
    env.gen_ordered_pct = 20;
    env.gen_domains = 2;
    env.gen_poison_pct = 0;
    env.gen_on = 1'b1;
    wait_cycles(200);

    // The partner stops taking requests. Unordered requests use up the
    // request credit it held out, so that nothing more of the class can
    // leave on the port. No error came before, so the capture is emptied
    // for the stall.
    apb_write(env.reg_err_cap_info, 32'h8000_0000);
    env.model.arm_stall(stalled, NUM_CLASSES'(1) << CLS_REQ);
    env.port[stalled].sink_hold[CLS_REQ] = 1'b1;
    hold_at = env.cycle;
    // Five-flit data keeps a message open on tx most of the time, so the
    // firing is likely to find one, which must be sent to its tail
    feed_start(feeder, alias_node, '{OP_SNP_CUR, OP_RSP_S, OP_CMP_DATA}, MAX_PAYLOAD_FLITS);
    for (int i = 0; i < cfg.gen_credits + cfg.vcs_per_class + 8; i++) begin
      env.port[filler].send(plain_msg(OP_RD_CUR, node));
    end
    // The switch may queue every unordered request on one VC, so one
    // ordered request on each VC takes any dedicated credit left. They come
    // from another port, because the requests above may fill the filler's
    // rx buffer.
    for (int v = 0; v < cfg.vcs_per_class; v++) env.port[eater].send(ordered_msg(OP_RD_CUR, node, v));
    waited = 0;
    while (!tx_request_credit_spent(stalled) && waited < 2000) begin
      wait_feeding(1);
      waited++;
    end
    if (!tx_request_credit_spent(stalled)) begin
      csw_log::error($sformatf("the switch still holds request credit of port %0d %0d cycles after its partner stopped taking requests",
                               stalled, waited));
    end

    // The pinned request domain, sent before the request timer can fire,
    // with requests of the same rx port to another port beside it
    other_before = env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ];
    delivered_before = env.model.delivered;
    for (int i = 0; i < 6; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      pinned.push_back(m);
      m = plain_msg(OP_RD_CUR, 3);
      env.port[src].send(m);
      beside.push_back(m);
    end
    wait_feeding(30);
    feed_step();
    apb_write(env.reg_route[node], route_value(other, 0, 0, 0, 4'b0001));

    // Responses, snoops and single-flit data have kept flowing into the
    // port since the hold, so its partner keeps returning credit of those
    // classes until the port stalls
    waited = 0;
    do begin
      feed_step();
      apb_read(env.reg_crd_stalled, value);
      waited += 4;
    end while (!value[stalled] && waited < 2000 + 32 * timeout_ticks * TICK_CYCLES);
    seen_setup = read_setup;
    feed_stop();
    if (!value[stalled]) begin
      csw_log::error($sformatf("CRD_STALLED bit %0d not set %0d cycles after its partner stopped returning request credit; %0d request flits received on its tx in all and %0d of other classes since the pinned domain was sent, the switch holds %0d protected and %0d general credits of it",
                               stalled, env.cycle - hold_at, env.port[stalled].rcvd_cls_flits[CLS_REQ],
                               env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ] - other_before,
                               env.port[stalled].sw_prot, env.port[stalled].sw_gen));
      env.gen_on = 1'b0;
      env.port[stalled].sink_hold[CLS_REQ] = 1'b0;
      return;
    end
    if (value != (32'h1 << stalled)) csw_log::error($sformatf("CRD_STALLED %08h, expected only bit %0d", value, stalled));
    if (tx_partial_class(stalled, CLS_REQ)) begin
      csw_log::error($sformatf("request class of port %0d stalled with a request cut on tx", stalled));
    end
    $display("ORDER class stall: CRD_STALLED bit %0d read set with setup in cycle %0d, %0d cycles after the partner stopped taking requests, %0d flits of other classes sent on it after the pinned domain",
             stalled, seen_setup, env.cycle - hold_at,
             env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ] - other_before);
    if (env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ] < other_before + 4) begin
      csw_log::error($sformatf("%0d flits of other classes left on the port while its request class waited, expected a steady stream",
                               env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ] - other_before));
    end
    if (env.model.delivered - delivered_before < 50) begin
      csw_log::error($sformatf("only %0d messages delivered while the port's request class waited",
                               env.model.delivered - delivered_before));
    end

    // The stall event is the first error of the test, and names the port
    // and the request class
    expect_stall_capture(stalled, CLS_REQ, "request credit withheld", seen_setup);
    env.model.log_stall(stalled, CLS_REQ, env.cycle);

    // No request leaves on the port while its class is stalled, every
    // pinned request is answered on its own rx port, and the feeder's
    // snoops, responses and data still leave there
    tx_before = env.port[stalled].rcvd_cls_flits[CLS_REQ];
    live_before = env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ];
    feed_start(feeder, alias_node, '{OP_SNP_CUR, OP_RSP_S, OP_CMP_DATA}, MAX_PAYLOAD_FLITS);
    bound = 0;
    foreach (env.model.by_tag[tag]) begin
      csw_group g = env.model.by_tag[tag];
      if (g.armed && !g.done && g.stall_port == stalled) bound += g.msg.flit.size();
    end
    bound = STALL_DISCARD_CYCLES * bound + 300;
    waited = 0;
    while (waited < bound) begin
      bit all_done = 1'b1;
      foreach (pinned[i]) if (pinned[i].grp == null || !pinned[i].grp.done) all_done = 1'b0;
      if (all_done) break;
      wait_feeding(10);
      waited += 10;
    end
    feed_stop();
    answered = 0;
    foreach (pinned[i]) begin
      if (pinned[i].grp == null || !pinned[i].grp.done) begin
        csw_log::error($sformatf("pinned tag %0d still in the switch %0d cycles after the stall",
                                 pinned[i].tag, bound));
      end else if (pinned[i].grp.deliver_port != src) begin
        csw_log::error($sformatf("pinned tag %0d left on port %0d, expected an error response on port %0d",
                                 pinned[i].tag, pinned[i].grp.deliver_port, src));
      end else begin
        answered++;
      end
    end
    $display("ORDER class stall: %0d of %0d pinned requests answered after %0d cycles (bound %0d)",
             answered, pinned.size(), waited, bound);

    // The domain drained, so it takes the entry written meanwhile
    for (int i = 0; i < 4; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 5);
      env.port[src].send(m);
      moved.push_back(m);
    end
    waited = 0;
    while (waited < 1000) begin
      bit all_done = 1'b1;
      foreach (moved[i]) if (moved[i].grp == null || !moved[i].grp.done) all_done = 1'b0;
      if (all_done) break;
      wait_cycles(10);
      waited += 10;
    end
    foreach (moved[i]) expect_port(moved[i], other, "pinned domain after the stall answered its requests");
    foreach (beside[i]) expect_done(beside[i], "request to another port beside the pinned domain");
    apb_expect(env.reg_crd_stalled, 32'h1 << stalled, 32'hFFFF_FFFF, "CRD_STALLED before the link retrains");
    if (env.port[stalled].rcvd_cls_flits[CLS_REQ] != tx_before) begin
      csw_log::error($sformatf("port %0d sent %0d request flits while its request class was stalled",
                               stalled, env.port[stalled].rcvd_cls_flits[CLS_REQ] - tx_before));
    end
    if (env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ] < live_before + 4) begin
      csw_log::error($sformatf("%0d flits of other classes left on port %0d while its request class was stalled, expected a steady stream",
                               env.port[stalled].rcvd_flits - env.port[stalled].rcvd_cls_flits[CLS_REQ] - live_before,
                               stalled));
    end

    // The partner takes requests again and retrains its link
    env.port[stalled].sink_hold[CLS_REQ] = 1'b0;
    env.port[stalled].partner_down_left = 12;
    wait_cycles(3);
    env.model.disarm_stall(stalled);
    wait_cycles(40);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the link retrained");
    apb_write(env.reg_route[node], route_value(stalled, 0, 0, 0, 4'b0001));
    for (int i = 0; i < 4; i++) begin
      m = ordered_msg(OP_RD_CUR, node, 1);
      env.port[src].send(m);
      after.push_back(m);
    end
    wait_cycles(500);
    env.gen_on = 1'b0;
    drain();
    foreach (after[i]) expect_port(after[i], stalled, "request to the port after its link retrained");
    end_checks();
  endtask

  // Route-table writes that land while several ingresses route ordered and
  // unordered traffic to the entry's destination in the same cycles. Each
  // round blocks the old egress, so that the pinned domains stay in flight
  // across the write, releases one header a cycle from every source around
  // the write, and then drains the old egress. The model checks every
  // message against the entry of its header cycle and its domain's pin;
  // the test checks that the burst met the write and that the pinned
  // domains move only once drained.
  localparam int ROUTE_BURST = 18;
  localparam int ROUTE_ROUNDS = 6;

  task test_route_write_burst();
    int     node = 4;
    int     port_of[$];
    int     sources[$];
    int     burst_domain = 4;
    int     late_domain = 5;
    int     covered_rounds = 0;
    csw_msg m;

    start_switch();
    set_sinks(4, 4);
    // Destination ports of the rounds, each round moving the entry on
    for (int r = 0; r <= ROUTE_ROUNDS; r++) port_of.push_back((2 + 3 * r) % cfg.num_ports);
    apb_write(env.reg_route[node], route_value(port_of[0], 0, 0, 0, 4'b0001));
    for (int p = 0; p < cfg.num_ports && sources.size() < 8; p++) sources.push_back(p);
    for (int r = 0; r < ROUTE_ROUNDS && cfg.num_ports > sources.size(); r++) begin
      if (port_of[r] == sources.size()) port_of[r] = sources.size() + 1;
    end

    for (int r = 0; r < ROUTE_ROUNDS; r++) begin
      int          old_port = port_of[r];
      int          new_port = port_of[r + 1];
      // A port outside the sources where the build has one, so that the
      // domains it opens leave the sources' tracker entries alone
      int          filler = (cfg.num_ports > sources.size()) ? sources.size() :
                                                                 (old_port + 1) % cfg.num_ports;
      longint      at;
      longint      first_new;
      int          before_write = 0;
      int          last_old = 0;
      int          first_on_new = 0;
      csw_msg      burst[$];
      csw_msg      pinned[$];
      csw_msg      fresh[$];
      csw_msg      moved[$];
      csw_apb_req  req;

      // Domains pinned to the old egress, held there by its blocked sink
      env.port[old_port].sink_blocked = 1'b1;
      use_tx_credits(filler, old_port);
      use_dedicated_credits(filler, old_port);
      foreach (sources[i]) begin
        int s = sources[i];
        m = ordered_msg(OP_RD_CUR, node, 1);
        env.port[s].send(m);
        pinned.push_back(m);
        m = ordered_msg(OP_WR_POSTED, node, 2, 1);
        env.port[s].send(m);
        pinned.push_back(m);
      end
      wait_cycles(40);

      // A burst of one header a cycle from every source, with the write
      // landing inside it
      foreach (sources[i]) env.port[sources[i]].hold = 1'b1;
      foreach (sources[i]) begin
        int s = sources[i];
        for (int k = 0; k < ROUTE_BURST; k++) begin
          case ((k + i) % 6)
            0: m = ordered_msg(OP_RD_CUR, node, 1);
            1: m = plain_msg(OP_RD_CUR, node);
            2: m = ordered_msg(OP_WR_POSTED, node, 2, 1);
            3: m = plain_msg(OP_RSP_S, node);
            4: m = ordered_msg(OP_RD_CUR, node, burst_domain);
            default: m = plain_msg(OP_SNP_CUR, node);
          endcase
          env.port[s].send(m);
          burst.push_back(m);
          if ((k + i) % 6 inside {0, 2}) pinned.push_back(m);
        end
      end
      wait_cycles(1);
      foreach (sources[i]) env.port[sources[i]].hold = 1'b0;
      wait_cycles(4 + r);
      req = env.apb.push(1'b1, env.reg_route[node], route_value(new_port, 0, 0, 0, 4'b0001));
      while (!req.done) wait_cycles(1);
      at = req.done_cycle;
      // First header cycle that the model routes by the new entry
      first_new = env.model.rt_from[node][env.model.rt_from[node].size() - 1];
      wait_cycles(ROUTE_BURST + 10);

      // Headers on each side of the change, by ingress
      foreach (sources[i]) begin
        bit b = 1'b0;
        bit w = 1'b0;
        bit a = 1'b0;
        foreach (burst[k]) begin
          if (burst[k].src_port != sources[i]) continue;
          if (burst[k].hdr_cycle == first_new - 2) b = 1'b1;
          if (burst[k].hdr_cycle == first_new - 1) w = 1'b1;
          if (burst[k].hdr_cycle == first_new) a = 1'b1;
        end
        before_write += b;
        last_old += w;
        first_on_new += a;
      end
      $display("ROUTE round %0d: entry %0d from port %0d to %0d, access phase in cycle %0d, new entry from headers of cycle %0d; headers from %0d, %0d and %0d of %0d ingresses in the last two cycles of the old entry and the first of the new",
               r, node, old_port, new_port, at, first_new, before_write, last_old, first_on_new,
               sources.size());
      if (last_old >= 2 && first_on_new >= 2) covered_rounds++;

      // Later messages of the pinned domains stay on the old egress, and a
      // domain not in flight takes the new entry
      foreach (sources[i]) begin
        int s = sources[i];
        m = ordered_msg(OP_RD_CUR, node, 1);
        env.port[s].send(m);
        pinned.push_back(m);
        m = ordered_msg(OP_WR_POSTED, node, 2, 1);
        env.port[s].send(m);
        pinned.push_back(m);
        m = ordered_msg(OP_RD_CUR, node, late_domain);
        env.port[s].send(m);
        fresh.push_back(m);
      end
      wait_cycles(100);
      foreach (fresh[i]) expect_port(fresh[i], new_port, "domain not in flight after a route write");
      foreach (pinned[i]) expect_waiting(pinned[i], "pinned domain behind a blocked egress");

      // Drained, the pinned domains follow the new entry
      env.port[old_port].sink_blocked = 1'b0;
      drain();
      foreach (pinned[i]) expect_port(pinned[i], old_port, "pinned domain across a route write");
      foreach (sources[i]) begin
        int s = sources[i];
        m = ordered_msg(OP_RD_CUR, node, 1);
        env.port[s].send(m);
        moved.push_back(m);
        m = ordered_msg(OP_WR_POSTED, node, 2, 1);
        env.port[s].send(m);
        moved.push_back(m);
      end
      drain();
      foreach (moved[i]) expect_port(moved[i], new_port, "drained domain after a route write");
    end
    if (covered_rounds < ROUTE_ROUNDS / 2) begin
      csw_log::error($sformatf("only %0d of %0d rounds had headers from two ingresses in the last cycle of the old entry and in the first of the new",
                               covered_rounds, ROUTE_ROUNDS));
    end
    end_checks();
  endtask

  // Every tracker entry of one class held by domains to a home that stopped
  // taking that class. Other traffic of the port keeps moving, and a new
  // domain waits unrouted until an entry frees.
  task order_full_phase(int cls, int other, int moved_to);
    int     src = 0;
    int     home = 3;
    int     op = (cls == CLS_REQ) ? OP_RD_CUR : OP_WR_POSTED;
    int     len = (cls == CLS_REQ) ? 0 : 1;
    int     other_op = (cls == CLS_REQ) ? OP_WR_POSTED : OP_RD_CUR;
    csw_msg m;
    csw_msg held[$];
    csw_msg moving[$];
    csw_msg waiting[$];

    env.port[home].sink_hold[cls] = 1'b1;
    for (int i = 0; i < 40; i++) env.port[2].send(plain_msg(op, home));
    wait_cycles(150);

    for (int domain = 0; domain < 4; domain++) begin
      for (int i = 0; i < 2; i++) begin
        m = ordered_msg(op, home, domain, len);
        env.port[src].send(m);
        held.push_back(m);
      end
    end
    wait_cycles(60);

    // A fifth domain waits, and a message of a held domain queues behind it
    m = ordered_msg(op, other, 9, len);
    env.port[src].send(m);
    waiting.push_back(m);
    m = ordered_msg(op, home, 0, len);
    env.port[src].send(m);
    held.push_back(m);
    m = ordered_msg(op, other, 10, len);
    env.port[src].send(m);
    waiting.push_back(m);

    // Unordered traffic of the class, the other ordered class, snoops,
    // responses, and traffic from the home itself
    for (int i = 0; i < 4; i++) begin
      m = plain_msg(op, other);
      env.port[src].send(m);
      moving.push_back(m);
      m = ordered_msg(other_op, other, i);
      env.port[src].send(m);
      moving.push_back(m);
      m = plain_msg(OP_SNP_INV, (cls == CLS_REQ) ? home : other);
      env.port[src].send(m);
      moving.push_back(m);
      m = plain_msg(OP_RSP_S, (cls == CLS_REQ) ? home : other);
      env.port[src].send(m);
      moving.push_back(m);
      m = plain_msg(OP_CMP, src);
      env.port[home].send(m);
      moving.push_back(m);
      m = plain_msg(OP_CMP_DATA, src);
      env.port[home].send(m);
      moving.push_back(m);
      if (cls == CLS_REQ) begin
        m = plain_msg(OP_RSP_I_DATA, home);
        env.port[src].send(m);
        moving.push_back(m);
      end
    end
    wait_cycles(300);
    foreach (moving[i]) expect_done(moving[i], "traffic beside full tracker entries");
    foreach (waiting[i]) expect_waiting(waiting[i], "domain with every tracker entry taken");
    expect_waiting(held[held.size()-1], "domain to a stalled home");

    // The waiting domains are routed by the entry as it is when they leave
    // the queue
    apb_write(env.reg_route[other], route_value(moved_to, 0, 0, 0, 4'b0001));
    wait_cycles(50);
    foreach (waiting[i]) expect_waiting(waiting[i], "domain with every tracker entry taken");
    env.port[home].sink_hold[cls] = 1'b0;
    drain();
    foreach (waiting[i]) expect_port(waiting[i], moved_to, "domain that waited for an entry");
    foreach (held[i]) expect_port(held[i], home, "domain to a stalled home");
  endtask

  task test_order_full();
    start_switch();
    // The eviction completions below are held for their slice, which
    // takes none until the sweep after reset is over
    if (cfg.filter_present) wait_init_done();
    set_sinks(4, 4);
    order_full_phase(CLS_REQ, 6, 7);
    order_full_phase(CLS_DAT, 5, 2);
    end_checks();
  endtask

  // Routed ordered messages discarded by the head timeout, over and over,
  // must still drain their domains, so that a route write moves them all
  task test_order_timeout();
    int     src = 1;
    int     target = 4;
    int     next = 6;
    csw_msg m;
    csw_msg moved[$];

    start_switch();
    set_sinks(4, 4);
    // Full buffers on the way keep the routed messages at their queue heads,
    // where the head timeout applies
    env.model.allow_timeout = 1'b1;
    env.port[target].sink_blocked = 1'b1;
    fill_path(2, target);
    apb_write(env.reg_head_timeout, 32'h1);
    for (int round = 0; round < 33; round++) begin
      for (int domain = 0; domain < 8; domain++) begin
        env.port[src].send(ordered_msg(OP_RD_CUR, target, domain));
        env.port[src].send(ordered_msg(OP_WR_POSTED, target, domain, 1));
      end
    end
    wait_cycles(2000);
    env.port[target].sink_blocked = 1'b0;
    drain();
    apb_write(env.reg_head_timeout, 32'h0);
    wait_cycles(100);
    env.model.settle(env.cycle);
    env.model.allow_timeout = 1'b0;
    $display("head timeouts: %0d", env.model.timeouts);
    if (env.model.timeouts < 3 * csw_model::TRACKER_ENTRIES) begin
      csw_log::error($sformatf("%0d head timeouts behind the blocked egress, expected at least %0d",
                               env.model.timeouts, 3 * csw_model::TRACKER_ENTRIES));
    end

    apb_write(env.reg_route[target], route_value(next, 0, 0, 0, 4'b0001));
    for (int domain = 0; domain < 8; domain++) begin
      m = ordered_msg(OP_RD_CUR, target, domain);
      env.port[src].send(m);
      moved.push_back(m);
      m = ordered_msg(OP_WR_POSTED, target, domain, 2);
      env.port[src].send(m);
      moved.push_back(m);
    end
    drain();
    foreach (moved[i]) expect_port(moved[i], next, "domain drained by head timeouts");
    end_checks();
  endtask

  // Ordered messages cut on tx by a link partner reset still drain their
  // domains
  task test_order_link_cut();
    int     target = 5;
    int     next = 6;
    int     cuts = 0;
    csw_msg m;
    csw_msg moved[$];

    start_switch();
    set_sinks(2, 2);
    for (int round = 0; round < 6; round++) begin
      int waited = 0;
      for (int i = 0; i < 9; i++) begin
        env.port[i % 3].send(ordered_msg(OP_WR_POSTED, target, i % 4, MAX_PAYLOAD_FLITS));
        env.port[i % 3].send(ordered_msg(OP_RD_CUR, target, i % 4));
      end
      while (!tx_partial(target) && waited < 300) begin
        wait_cycles(1);
        waited++;
      end
      if (tx_partial(target)) begin
        env.port[target].partner_down_left = env.rng.range(8, 30);
        cuts++;
      end
      wait_cycles(150);
    end
    drain();
    if (env.model.lost == 0) csw_log::error($sformatf("no message was cut on tx in %0d link resets", cuts));

    apb_write(env.reg_route[target], route_value(next, 0, 0, 0, 4'b0001));
    for (int p = 0; p < 3; p++) begin
      for (int domain = 0; domain < 4; domain++) begin
        m = ordered_msg(OP_WR_POSTED, target, domain, 1);
        env.port[p].send(m);
        moved.push_back(m);
        m = ordered_msg(OP_RD_CUR, target, domain);
        env.port[p].send(m);
        moved.push_back(m);
      end
    end
    drain();
    foreach (moved[i]) expect_port(moved[i], next, "domain drained by a link reset");
    end_checks();
  endtask

  // Block reset with domains in flight and waiting, and a route write in the
  // first cycle after reset
  task test_order_reset();
    int         target = 3;
    int         next = 6;
    longint     rise;
    csw_apb_req early;
    csw_msg     m;
    csw_msg     moved[$];

    start_switch();
    set_sinks(4, 4);
    env.port[target].sink_blocked = 1'b1;
    use_tx_credits(2, target);
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == target || p == 2) continue;
      for (int domain = 0; domain < 6; domain++) begin
        env.port[p].send(ordered_msg(OP_RD_CUR, target, domain));
        env.port[p].send(ordered_msg(OP_WR_POSTED, target, domain, 1 + domain % 4));
        env.port[p].send(plain_msg(env.random_op(domain % NUM_CLASSES), (p + 1) % cfg.num_ports));
      end
    end
    wait_cycles(200);

    rise = env.start_reset(4);
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b1;
    env.port[target].sink_blocked = 1'b0;
    while (env.cycle < rise - 1) @(posedge vif.clk);
    early = env.apb.push(1'b1, env.reg_route[target], route_value(next, 0, 0, 0, 4'b0001));
    early.start_at = rise;
    while (!early.done) @(posedge vif.clk);
    if (early.done_cycle < rise + 2 || early.slverr) begin
      csw_log::error($sformatf("route write started at reset release completed in cycle %0d (release %0d), pslverr %0d",
                               early.done_cycle, rise, early.slverr));
    end
    wait_links_up();
    apb_expect(env.reg_route[target], route_value(next, 0, 0, 0, 4'b0001), '1,
               "route written in the first cycle after reset");
    plan_identity_routes();
    route_plan[target] = route_value(next, 0, 0, 0, 4'b0001);
    program_routes();
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b0;

    // The tracker starts empty, so the domains of before take the new entry
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == target) continue;
      for (int domain = 0; domain < 6; domain++) begin
        m = ordered_msg(OP_RD_CUR, target, domain);
        env.port[p].send(m);
        moved.push_back(m);
      end
    end
    drain();
    foreach (moved[i]) expect_port(moved[i], next, "domain after a block reset");
    end_checks();
  endtask

  // Mostly ordered random traffic over a few destinations and many domains,
  // with route writes throughout
  task test_order_random();
    plan_random_routes(0);
    start_switch(1'b0);
    set_stalls(10, 4);
    set_sinks(16, 8);
    for (int d = 0; d < 6; d++) env.gen_dst_ids.push_back(d);
    env.gen_ordered_pct = 85;
    env.gen_domains = 16;
    env.gen_poison_pct = 0;
    env.gen_cls_weight[CLS_REQ] = 3;
    env.gen_cls_weight[CLS_DAT] = 3;
    env.gen_rate = 50;
    env.gen_on = 1'b1;
    for (int i = 0; i < 150; i++) begin
      wait_cycles(env.rng.range(5, 40));
      apb_write(env.reg_route[env.rng.below(6)], random_route(0));
      if (i % 10 == 0) env.port[env.rng.below(cfg.num_ports)].sink_lat_max = env.rng.range(0, 60);
    end
    end_checks();
  endtask

  // A held ordered read keeps the later ordered requests of its port waiting.
  // Agent 0's ordered read A of line X parks in its slice behind the open
  // read of agent 1, which the home holds. Read C of A's domain, on another
  // slice, and read E of another domain, which comes while C waits, must
  // stay at the ingress until A is released, however free their own slices
  // are, and C must not have sent its Lookup. E goes to the home by a node ID
  // of its own, whose route entry is rewritten meanwhile to the other home,
  // so E must take the new entry, while C keeps the port its domain is
  // pinned to. An unordered read of the port goes on.
  task test_order_held_read();
    localparam int ALIAS = 60;
    logic [ADDR_W-1:0] line_x = line_addr(0, 61, 401);
    logic [ADDR_W-1:0] line_y = line_addr(1, 61, 401);
    logic [ADDR_W-1:0] line_z = line_addr(2, 61, 401);
    logic [ADDR_W-1:0] line_w = line_addr(3, 61, 401);
    csw_coh_agent      a0;
    csw_coh_agent      a1;
    csw_coh_home       held_home;
    csw_msg            read_a;
    csw_msg            read_c;
    csw_msg            read_e;
    int                pinned_port;
    int                moved_to;
    int                snoops;
    int                reads;
    int                waited = 0;

    coh_build(2);
    coh_start();
    a0 = agent[0];
    a1 = agent[1];
    held_home = home[0];
    pinned_port = home[0].ports[0];
    moved_to = home[1].ports[0];
    apb_write(env.reg_route[ALIAS], route_value(pinned_port, 0, 0, 0, 4'b0001));
    env.coh.home_map[line_x] = home[0].node;
    env.coh.home_map[line_y] = home[0].node;
    env.coh.home_map[line_z] = ALIAS;
    env.coh.home_map[line_w] = home[1].node;

    held_home.hold_requests = 1'b1;
    a1.request(OP_RD_SHARED, line_x);
    wait_held(held_home, 1);

    a0.request(OP_RD_SHARED, line_x, 1);
    read_a = a0.last_request;
    a0.request(OP_RD_SHARED, line_y, 1);
    read_c = a0.last_request;
    // E's domain shares C's rx VC in every build, and E is sent after C's
    // header, so E reaches the switch while C waits
    while (read_c.hdr_cycle < 0 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    a0.request(OP_RD_SHARED, line_z, 5);
    read_e = a0.last_request;
    waited = 0;
    wait_cycles(20);
    apb_write(env.reg_route[ALIAS], route_value(moved_to, 0, 0, 0, 4'b0001));
    a0.request(OP_RD_SHARED, line_w);
    wait_stable(a0, line_w, 1000);

    // C has sent no Lookup, so agent 0's bit of Y is clear and a snoop of Y
    // is answered for it by the filter. The I/O read goes by the alias to
    // the home that takes requests.
    snoops = a0.snoops_seen;
    reads = io[0].reads_done;
    env.coh.home_map[line_y] = ALIAS;
    io[0].issue(OP_RD_CUR, line_y);
    while (io[0].reads_done == reads && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    if (io[0].reads_done == reads) csw_log::error("the I/O read of line Y did not complete");
    if (a0.snoops_seen != snoops) begin
      csw_log::error("a snoop of line Y reached agent 0 while its ordered read of Y waited behind a held read");
    end
    wait_cycles(200);
    expect_waiting(read_a, "ordered read parked in its slice");
    expect_waiting(read_c, "ordered read behind a held read of its domain");
    expect_waiting(read_e, "ordered read that came while the port's queue was not empty");

    held_home.release_all();
    coh_drain();
    expect_port(read_a, pinned_port, "parked ordered read after its line was completed");
    expect_port(read_c, pinned_port, "ordered read of a domain pinned by a held read");
    expect_port(read_e, moved_to, "ordered read routed after the held read was released");
    if (!a0.holds(line_x) || !a0.holds(line_y) || !a0.holds(line_z)) begin
      csw_log::error("agent 0 does not hold every line it read");
    end
    coh_end();
  endtask

  // A data message that waits for a tracker entry joins the port's wait
  // queue only once its tail is in. Port 0 has three data domains pinned to
  // a home that takes no data and a fourth pinned to a port that takes none
  // for now. A fifth domain's two-flit message W waits for an entry, and
  // message S of a sixth domain comes behind it with its payload slowed.
  // The fourth domain then drains, W leaves and drains too, and while S is
  // still coming, message P of a new domain arrives on another VC. Three
  // domains are in flight and the queue holds no whole message, so P must
  // be routed at once by the entry at its header, not by the one written
  // just after.
  task test_order_partial_wait();
    localparam int SLOW_GAP = 150;
    int     src = 0;
    int     home = 3;
    int     other = 5;
    int     side = 6;
    int     target = 7;
    int     moved_to = 2;
    int     waited = 0;
    csw_msg m;
    csw_msg first;
    csw_msg slow;
    csw_msg fresh;
    csw_msg held[$];
    csw_msg drained[$];

    start_switch();
    if (cfg.vcs_per_class < 2) csw_log::error("order_partial_wait needs two VCs a class");
    set_sinks(4, 4);

    // Use up the data credits of the home and of the side port
    env.port[home].sink_hold[CLS_DAT] = 1'b1;
    env.port[side].sink_hold[CLS_DAT] = 1'b1;
    for (int i = 0; i < 60; i++) begin
      m = plain_msg(OP_WR_POSTED, home, 1);
      m.vc = i % cfg.vcs_per_class;
      env.port[4].send(m);
      m = plain_msg(OP_WR_POSTED, side, 1);
      m.vc = i % cfg.vcs_per_class;
      env.port[8].send(m);
    end
    wait_cycles(150);

    // Each domain keeps its last message in the switch
    for (int i = 0; i < 3; i++) begin
      for (int domain = 0; domain < 3; domain++) begin
        m = ordered_msg(OP_WR_POSTED, home, domain, 1);
        env.port[src].send(m);
        held.push_back(m);
      end
      m = ordered_msg(OP_WR_POSTED, side, 3, 1);
      env.port[src].send(m);
      drained.push_back(m);
    end
    wait_cycles(60);
    for (int i = held.size() - 3; i < held.size(); i++) begin
      expect_waiting(held[i], "data domain to a home that takes no data");
    end
    expect_waiting(drained[drained.size()-1], "data domain to a port that takes no data");

    // Domains 5 and 9 are on VC 1 and domain 4 on VC 0 in every build with
    // two or four VCs a class
    first = ordered_msg(OP_WR_POSTED, other, 5, 1);
    env.port[src].send(first);
    slow = ordered_msg(OP_WR_POSTED, other, 9, 4);
    slow.gap = SLOW_GAP;
    env.port[src].send(slow);
    while (slow.hdr_cycle < 0 && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(20);
    expect_waiting(first, "data message that came with every tracker entry taken");
    env.port[side].sink_hold[CLS_DAT] = 1'b0;
    waited = 0;
    while (!(drained[drained.size()-1].grp.done && first.grp.done) && waited < 300) begin
      wait_cycles(1);
      waited++;
    end
    wait_cycles(10);
    foreach (drained[i]) expect_done(drained[i], "data domain to the released port");
    expect_done(first, "data message that waited for an entry");

    fresh = ordered_msg(OP_WR_POSTED, target, 4, 1);
    env.port[src].send(fresh);
    wait_cycles(20);
    if (fresh.hdr_cycle < 0) csw_log::error("the new domain's message was not sent");
    if (slow.tail_cycle >= 0 && slow.tail_cycle <= fresh.hdr_cycle) begin
      csw_log::error($sformatf("the slowed message's tail came in cycle %0d, before the new domain's header",
                               slow.tail_cycle));
    end
    apb_write(env.reg_route[target], route_value(moved_to, 0, 0, 0, 4'b0001));
    wait_cycles(20);
    env.port[home].sink_hold[CLS_DAT] = 1'b0;

    end_checks();
    foreach (held[i]) expect_port(held[i], home, "data domain pinned to the home");
    expect_port(first, other, "message that waited for a tracker entry");
    expect_port(slow, other, "message that waited for a tracker entry");
    expect_port(fresh, target, "new domain's message that came while the queue held no whole message");
  endtask

  // A header that arrives while a waiting message of its port and class is
  // still being received must not wait behind it, because the queue holds
  // only whole messages. Port 0 has three data domains pinned to a home that
  // takes no data and a fourth (domain 3) pinned to a port that takes none
  // for now, so the next new domain's message waits for an entry. Its
  // payload is held back at the sender while two more messages come on
  // another VC, each with its payload held too. The first is of domain 3
  // and pinned at its header, and domain 3 drains before its payload is
  // sent, so a switch that made it wait would route it afresh by the entry
  // rewritten meanwhile. The second starts a new domain with three in flight
  // and is routed at its header. Its entry is rewritten before its payload
  // is sent, so a switch that made it wait would take the new entry.
  task test_order_partial_header();
    int     src = 0;
    int     home = 3;
    int     other = 5;
    int     side = 6;
    int     target = 7;
    int     moved_to = 2;
    int     waited;
    csw_msg m;
    csw_msg whole;
    csw_msg pinned;
    csw_msg fresh;
    csw_msg held[$];
    csw_msg drained[$];

    start_switch();
    if (cfg.vcs_per_class < 2) csw_log::error("order_partial_header needs two VCs a class");
    set_sinks(4, 4);

    // Use up the data credits of the home and of the side port
    env.port[home].sink_hold[CLS_DAT] = 1'b1;
    env.port[side].sink_hold[CLS_DAT] = 1'b1;
    for (int i = 0; i < 60; i++) begin
      m = plain_msg(OP_WR_POSTED, home, 1);
      m.vc = i % cfg.vcs_per_class;
      env.port[4].send(m);
      m = plain_msg(OP_WR_POSTED, side, 1);
      m.vc = i % cfg.vcs_per_class;
      env.port[8].send(m);
    end
    wait_cycles(150);

    // Four data domains in flight, each with its last message in the switch
    for (int i = 0; i < 3; i++) begin
      for (int domain = 0; domain < 3; domain++) begin
        m = ordered_msg(OP_WR_POSTED, home, domain, 1);
        env.port[src].send(m);
        held.push_back(m);
      end
      m = ordered_msg(OP_WR_POSTED, side, 3, 1);
      env.port[src].send(m);
      drained.push_back(m);
    end
    wait_cycles(60);
    expect_waiting(held[held.size()-1], "data domain to a home that takes no data");
    expect_waiting(drained[drained.size()-1], "data domain to a port that takes no data");

    // Domain 4 is on VC 0, and domains 3 and 5 share another VC
    whole = ordered_msg(OP_WR_POSTED, other, 4, 4);
    whole.hold_payload = 1'b1;
    env.port[src].send(whole);
    wait_header(whole);

    // Pinned domain drained before the tail
    pinned = ordered_msg(OP_WR_POSTED, side, 3, 2);
    pinned.hold_payload = 1'b1;
    env.port[src].send(pinned);
    wait_header(pinned);
    expect_waiting(drained[drained.size()-1], "data domain to a port that takes no data");
    wait_cycles(20);
    apb_write(env.reg_route[side], route_value(moved_to, 0, 0, 0, 4'b0001));
    env.port[side].sink_hold[CLS_DAT] = 1'b0;
    waited = 0;
    while (!drained[drained.size()-1].grp.done && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    foreach (drained[i]) expect_done(drained[i], "data domain to the released port");
    wait_cycles(20);
    pinned.hold_payload = 1'b0;
    wait_done(pinned);
    expect_port(pinned, side, "message of a pinned domain whose header came while a waiting message was still being received");

    // New domain, entry rewritten between its header and its tail
    wait_cycles(20);
    fresh = ordered_msg(OP_WR_POSTED, target, 5, 2);
    fresh.hold_payload = 1'b1;
    env.port[src].send(fresh);
    wait_header(fresh);
    wait_cycles(20);
    apb_write(env.reg_route[target], route_value(moved_to, 0, 0, 0, 4'b0001));
    wait_cycles(20);
    fresh.hold_payload = 1'b0;
    wait_done(fresh);
    expect_port(fresh, target, "new domain's message whose header came while a waiting message was still being received");

    // The waiting message takes an entry once it is whole
    expect_waiting(whole, "data message that came with every tracker entry taken");
    whole.hold_payload = 1'b0;
    wait_done(whole);
    expect_port(whole, other, "message that waited for a tracker entry");
    env.port[home].sink_hold[CLS_DAT] = 1'b0;

    end_checks();
    foreach (held[i]) expect_port(held[i], home, "data domain pinned to the home");
  endtask

  // A home whose device stops taking requests, flooded with requests from
  // every port. Snoops, responses and data to the home must still move at
  // 33 flits per credit round trip. The home's adapter returns each credit
  // so that the switch can spend it again 40 cycles after it spent it (the
  // adapter's 38 cycles and the switch's two), so the check is 33 flits
  // every 40 cycles. With crd_timeout set, the window runs many times that
  // many ticks, so the request class of the home stalls alone and its
  // requests are answered with error responses, while the home keeps taking
  // the other classes at the same rate.
  task test_protected_pool(int crd_timeout = 0);
    int     home = cfg.num_ports - 1;
    int     window = 2000;
    longint start_flits;
    longint start_req;
    longint start_idle;
    int     owed;
    longint flits;
    real    per_round_trip;
    int     from_home = 0;
    csw_msg sent_home[$];

    start_switch();
    // Eviction completions from the home are held for their slice, which
    // takes none until the sweep after reset is over, and the home's rx runs
    // at full rate, so a backlog left by the sweep would never drain
    if (cfg.filter_present) wait_init_done();
    set_sinks(2, 2);
    env.port[home].sink_lat_min = 18;
    env.port[home].sink_lat_max = 18;
    env.port[home].ret_lat_min = 19;
    env.port[home].ret_lat_max = 19;
    env.port[home].sink_hold[CLS_REQ] = 1'b1;
    if (crd_timeout != 0) begin
      apb_write(env.reg_crd_timeout, crd_timeout);
      env.model.arm_stall(home, NUM_CLASSES'(1) << CLS_REQ);
    end

    for (int c = 0; c < 500 + window; c++) begin
      for (int p = 0; p < cfg.num_ports - 1; p++) begin
        int requests = 0;
        for (int v = 0; v < cfg.vcs_per_class; v++) requests += env.port[p].pend[cfg.gvc(CLS_REQ, v)].size();
        if (requests < 4) begin
          env.port[p].send(plain_msg(OP_RD_CUR, home));
        end
        if (p < 4 && env.port[p].queued() < 12) begin
          int cls = 1 + env.rng.below(3);
          env.port[p].send(plain_msg(env.random_op(cls), home, cls == CLS_DAT ? 1 : -1));
        end
      end
      if (env.port[home].queued() < 4) begin
        csw_msg m = plain_msg(env.rng.chance(50) ? OP_CMP : OP_CMP_DATA, env.rng.below(home));
        env.port[home].send(m);
        sent_home.push_back(m);
      end
      if (c == 500) begin
        start_flits = env.port[home].rcvd_flits - env.port[home].rcvd_cls_flits[CLS_REQ];
        start_req = env.port[home].rcvd_cls_flits[CLS_REQ];
        start_idle = env.port[home].idle_with_prot;
      end
      wait_cycles(1);
    end
    flits = env.port[home].rcvd_flits - env.port[home].rcvd_cls_flits[CLS_REQ] - start_flits;
    per_round_trip = 40.0 * real'(flits) / real'(window);
    $display("PERF protected pool build %s %0.1f snoop, response and data flits per 40 cycles into a port whose requests are blocked, check at least 33",
             cfg.name, per_round_trip);
    if (per_round_trip < 33.0) begin
      csw_log::error($sformatf("%0.1f flits per 40 cycles through the protected pool, expected at least 33",
                               per_round_trip));
    end
    owed = 0;
    foreach (env.model.by_tag[tag]) begin
      csw_group g = env.model.by_tag[tag];
      if (g.armed && !g.done && g.msg.side_cls != CLS_REQ && int'(g.msg.hdr.dst_id) == home) owed++;
    end
    $display("window: %0d request flits into the home, %0d cycles without a tx flit while the switch held protected credit for a whole message, %0d other messages for the home in the switch at the end",
             env.port[home].rcvd_cls_flits[CLS_REQ] - start_req,
             env.port[home].idle_with_prot - start_idle, owed);
    foreach (sent_home[i]) begin
      if (sent_home[i].hdr_cycle >= 0 && sent_home[i].hdr_cycle < env.cycle - 200) begin
        expect_done(sent_home[i], "traffic from the home");
        from_home++;
      end
    end
    if (from_home == 0) csw_log::error("the home sent nothing during the request flood");
    // Only the request class of the home has stalled, and its stall is the
    // first error of the test
    if (crd_timeout != 0) begin
      apb_expect(env.reg_crd_stalled, 32'h1 << home, 32'hFFFF_FFFF, "CRD_STALLED of a home that takes no request");
      expect_stall_capture(home, CLS_REQ, "home that takes no request", read_setup);
      env.model.log_stall(home, CLS_REQ, env.cycle);
    end

    env.port[home].sink_hold[CLS_REQ] = 1'b0;
    end_checks();
  endtask

  // A request that its ingress may have read ahead times out at the head of
  // its queue, and the request behind it is granted to an egress that has
  // been idle for a while, as soon as room comes back there. The second must
  // leave once as itself and the first only as its error response. The
  // egress is kept full by a home that takes no request, filled from another
  // port, and room comes back a few cycles after the first request's
  // response shows, at a different offset in each round. The later rounds
  // move the return of room across the tick on which the second request
  // times out, with a third request behind it.
  task test_timeout_read_ahead();
    int     home = cfg.num_ports - 1;
    int     filler = 1;
    int     vcs = cfg.vcs_per_class;
    // Request flits that the home's egress buffer and its partner's credits
    // take before requests wait at the ingress queue heads
    int     absorbed = 2 * vcs + (56 - 8 * (vcs - 1)) - 16 + (64 - 4 * vcs - 32);
    int     delivered = 0;
    int     answered = 0;
    int     waited;
    csw_msg first;
    csw_msg second;
    csw_msg third;
    start_switch();
    set_sinks(1, 1);
    env.model.allow_timeout = 1'b1;
    for (int round = 0; round < 33; round++) begin
      int src = round % 2 == 0 ? 0 : 2;
      apb_write(env.reg_head_timeout, 32'h0);
      env.port[home].sink_hold[CLS_REQ] = 1'b1;
      for (int i = 0; i < absorbed + 6; i++) env.port[filler].send(plain_msg(OP_RD_CUR, home));
      wait_cycles(absorbed + 300);
      // The requests left in the filler's queue time out
      apb_write(env.reg_head_timeout, 32'h3);
      wait_cycles(700);

      first = plain_msg(OP_RD_CUR, home);
      second = plain_msg(OP_RD_CUR, home);
      third = plain_msg(OP_RD_CUR, home);
      env.port[src].send(first);
      env.port[src].send(second);
      env.port[src].send(third);
      waited = 0;
      while ((first.grp == null || !first.grp.done) && waited < 400) begin
        wait_cycles(1);
        waited++;
      end
      if (first.grp == null || !first.grp.done || first.grp.deliver_port != src) begin
        csw_log::error($sformatf("round %0d: the first request was not answered on port %0d within %0d cycles",
                                 round, src, waited));
      end
      wait_cycles(round < 8 ? round : 28 + round);
      env.port[home].sink_hold[CLS_REQ] = 1'b0;
      waited = 0;
      while ((second.grp == null || !second.grp.done) && waited < 400) begin
        wait_cycles(1);
        waited++;
      end
      if (second.grp == null || !second.grp.done) begin
        csw_log::error($sformatf("round %0d: the second request neither left nor was answered", round));
      end else if (second.grp.deliver_port == home) begin
        delivered++;
      end else begin
        answered++;
      end
      drain();
    end
    $display("timeout read ahead: second request delivered in %0d rounds, answered in %0d", delivered,
             answered);
    if (delivered == 0) csw_log::error("the second request never reached the home, so no round tested a grant after the timeout");
    apb_write(env.reg_head_timeout, 32'h0);
    end_checks();
  endtask

  // A block reset clears the route table that routing uses, not only the
  // one that APB reads. Entries written before the reset and not written
  // again must leave requests, snoops and data unroutable, on every rx port,
  // and an entry written after the reset routes by its new value.
  task test_route_reset();
    int     node = 2;
    int     fresh = 3;
    longint rise;
    csw_msg m;
    start_switch();
    set_sinks(2, 2);
    for (int p = 0; p < cfg.num_ports; p++) env.port[p].send(plain_msg(OP_RD_CUR, node));
    drain();
    rise = env.start_reset(4);
    while (env.cycle < rise) wait_cycles(1);
    wait_links_up();
    apb_expect(env.reg_route[node], 32'h0, '1, "ROUTE after reset");
    apb_write(env.reg_route[fresh], route_value(cfg.num_ports - 1, 0, 0, 0, 4'b0001));
    wait_cycles(4);
    for (int p = 0; p < cfg.num_ports; p++) begin
      env.port[p].send(plain_msg(OP_RD_CUR, node));
      m = plain_msg(OP_SNP_INV, node);
      env.port[p].send(m);
      env.port[p].send(plain_msg(OP_WR_POSTED, node, 1));
      env.port[p].send(plain_msg(OP_RD_CUR, fresh));
    end
    drain();
    end_checks();
  endtask

  // One rx port sends a long run of single-flit messages of one class to
  // one egress, with nothing else in the switch and every sink ready. The
  // messages of one rx port follow each other on tx at one flit per cycle
  // (interface specification, Performance), so the run must leave at that
  // rate from its first message to its last.
  task test_voq_stream();
    int     count = 200;
    int     ops[3] = '{OP_RD_CUR, OP_SNP_CUR, OP_RSP_I};
    csw_msg run[$];
    longint first;
    longint last;
    real    rate;
    start_switch();
    set_sinks(0, 0);
    foreach (ops[k]) begin
      int src = k;
      int dst = (k + 3) % cfg.num_ports;
      run.delete();
      for (int i = 0; i < count; i++) begin
        csw_msg m = plain_msg(ops[k], dst);
        run.push_back(m);
        env.port[src].send(m);
      end
      drain();
      first = run[0].grp.deliver_cycle;
      last = first;
      foreach (run[i]) begin
        if (run[i].grp.deliver_cycle < first) first = run[i].grp.deliver_cycle;
        if (run[i].grp.deliver_cycle > last) last = run[i].grp.deliver_cycle;
      end
      rate = real'(count - 1) / real'(last - first);
      $display("PERF voq stream build %s class %0d port %0d to %0d: %0.2f messages per cycle on tx, check at least 0.95",
               cfg.name, k, src, dst, rate);
      if (rate < 0.95) begin
        csw_log::error($sformatf("single-flit run of class %0d from port %0d to port %0d left at %0.2f flits per cycle, expected one per cycle",
                                 k, src, dst, rate));
      end
    end
    end_checks();
  endtask

  // A live partner that returns every credit 100 cycles after its flit,
  // while single-flit responses from four ports keep its response VCs busy
  // and a data message of four payload flits waits for five credits at
  // once. The partner returns credit all the time, so with a short
  // CRD_TIMEOUT the port must not stall, and once the responses stop every
  // message is delivered.
  task test_stall_slow_partner();
    int     slow = cfg.num_ports - 1;
    csw_msg data[$];
    start_switch();
    if (cfg.filter_present) wait_init_done();
    set_sinks(0, 0);
    env.port[slow].ret_lat_min = 100;
    env.port[slow].ret_lat_max = 100;
    apb_write(env.reg_crd_timeout, 4);
    for (int c = 0; c < 2000; c++) begin
      for (int p = 0; p < 4; p++) begin
        if (env.port[p].queued() < 4) env.port[p].send(plain_msg(OP_RSP_I, slow));
      end
      if (c % 400 == 100) begin
        csw_msg m = plain_msg(OP_CMP_DATA, slow, MAX_PAYLOAD_FLITS);
        data.push_back(m);
        env.port[4].send(m);
      end
      wait_cycles(1);
    end
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED of a partner that returns credit");
    drain();
    foreach (data[i]) expect_port(data[i], slow, "data for a slow partner");
    end_checks();
  endtask

  // Saturation throughput of single-flit messages only, reported without a
  // target
  task test_perf_throughput_single();
    env.gen_cls_weight[CLS_DAT] = 0;
    perf_saturation("single-flit", 1'b0);
  endtask
