// Tests of the border between the ingresses and the fabric's first stage

// The messages of one rx port follow each other on tx at one flit per cycle
// (interface specification, Performance). A run is measured from the
// delivery of its first FANOUT_SETTLE messages, once the credits granted at
// link up no longer carry it, to its last. The 5% allows for the first and
// last measured message crossing paths whose latency differs by a few
// cycles.
localparam real FANOUT_RATE = 0.95;
localparam int FANOUT_COUNT = 400;
localparam int FANOUT_SETTLE = 64;

// Request domains that an rx port can hold in flight without a wait for a
// tracker entry (interface specification, Ordering domains)
localparam int FANOUT_DOMAINS = 4;

// Messages kept queued at each saturating sender of the reset test
localparam int MIDFLOW_QUEUE = 6;

// Cycles without a filler's request reaching a middle element after which
// the first-stage paths toward the held port are taken to be at their caps
localparam int FILL_QUIET = 60;

// Rounds of the head-timeout test, and the spread of the cycle in which the
// held port takes requests again, one tick pattern of HEAD_TIMEOUT = 3
localparam int TIMEOUT_ROUNDS = 8;
localparam int TIMEOUT_SPREAD = 64;

// Zero-load latency from rx to tx (interface specification, Performance): a
// single-flit message leaves 5 cycles after it arrived in the flat crossbar
// and 10 in the multistage fabric. A message with n payload flits sends its
// header 5 cycles after its tail arrived in the flat crossbar and 10 + 2n in
// the multistage fabric, and its flits follow one per cycle.
localparam int FLAT_LATENCY = 5;
localparam int MULTISTAGE_LATENCY = 10;

class csw_tests_border extends csw_tests_aged;

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  // Every port but src, ordered so that neighbours in the list lie in
  // different output elements where the build has several
  function void fanout_outputs(int src, ref int outs[$]);
    int elements = (cfg.fabric != 0) ? cfg.num_ports / 8 : 1;
    int per = cfg.num_ports / elements;
    outs.delete();
    for (int k = 0; k < per; k++) begin
      for (int j = 0; j < elements; j++) begin
        int p = j * 8 + k;
        if (p != src) outs.push_back(p);
      end
    end
  endfunction

  // Single-flit message with its fields fixed by the test. An unordered one
  // goes on VC 0, so that rx carries a run in the order it is fed.
  function csw_msg fanout_msg(int op, int dst, int domain = -1);
    csw_msg m = (domain >= 0) ? ordered_msg(op, dst, domain, 0) : plain_msg(op, dst, 0);
    if (domain < 0) m.vc = 0;
    return m;
  endfunction

  // Domains of one rx VC, so that they keep their order on rx as well
  function int fanout_domain(int k);
    return k * cfg.vcs_per_class;
  endfunction

  // Sends a run from one port back to back, each message once the one
  // before has started on rx
  task feed_run(int src, csw_msg run[$]);
    foreach (run[i]) begin
      env.port[src].send(run[i]);
      while (run[i].sent == 0 && !env.hung) wait_cycles(1);
    end
  endtask

  // Flits per cycle on tx over the steady part of a run: the flits of the
  // messages that completed after the first FANOUT_SETTLE, over the cycles
  // from that one's last flit to the run's last. Multi-flit messages bring
  // their earlier flits along, so a gapless run can read slightly above one.
  function void check_run_rate(csw_msg run[$], string what);
    longint at[$];
    int     flits[longint];
    longint first;
    longint last;
    longint count = 0;
    real    rate;
    longint rx_first = run[0].hdr_cycle;
    longint rx_last = run[run.size()-1].tail_cycle;
    foreach (run[i]) begin
      if (run[i].grp == null || !run[i].grp.done || run[i].grp.lost) begin
        csw_log::error($sformatf("%s: tag %0d not delivered", what, run[i].tag));
        return;
      end
      at.push_back(run[i].grp.deliver_cycle);
      if (flits.exists(run[i].grp.deliver_cycle)) flits[run[i].grp.deliver_cycle] += run[i].flit.size();
      else flits[run[i].grp.deliver_cycle] = run[i].flit.size();
    end
    at.sort();
    first = at[FANOUT_SETTLE];
    last = at[at.size()-1];
    foreach (flits[c]) if (c > first) count += flits[c];
    rate = real'(count) / real'(last - first);
    $display("PERF input fanout build %s %s: %0.3f flits per cycle on tx after the first %0d messages, rx run of %0d messages in %0d cycles, check at least %0.2f",
             cfg.name, what, rate, FANOUT_SETTLE, run.size(), rx_last - rx_first + 1, FANOUT_RATE);
    if (rate < FANOUT_RATE) begin
      csw_log::error($sformatf("%s: %0d flits left at %0.3f per cycle (cycles %0d to %0d), expected one per cycle",
                               what, count, rate, first, last));
    end
  endfunction

  // Messages of a run that crossed each middle element, from the output
  // element input of the last hop (input m * L + l comes from middle m)
  function void note_middles(csw_msg run[$], string what);
    int    count[int];
    string text = "";
    if (middles == 0) return;
    foreach (run[i]) begin
      string element;
      int    input_index;
      int    n;
      if (!csw_fab_paths::hops.exists(run[i].tag)) continue;
      n = csw_fab_paths::hops[run[i].tag].size();
      split_hop(csw_fab_paths::hops[run[i].tag][n-1], element, input_index);
      if (count.exists(input_index / (8 / middles))) count[input_index/(8/middles)]++;
      else count[input_index/(8/middles)] = 1;
    end
    for (int m = 0; m < middles; m++) text = {text, $sformatf(" %0d", count.exists(m) ? count[m] : 0)};
    csw_log::note($sformatf("%s: messages through middle elements 0 to %0d:%s", what, middles - 1, text));
  endfunction

  task run_and_check(int src, csw_msg run[$], string what);
    feed_run(src, run);
    drain();
    check_run_rate(run, what);
    note_middles(run, what);
  endtask

  // One rx port sends single-flit requests back to back, each to another
  // output than the last, with every sink ready and nothing else in the
  // switch: unordered over every other port, then ordered in four domains
  // whose outputs take turns
  task test_fab_input_fanout();
    int     src;
    int     outs[$];
    csw_msg run[$];
    start_switch();
    set_sinks(0, 0);
    src = env.rng.below(cfg.num_ports);
    fanout_outputs(src, outs);
    csw_log::note($sformatf("input fanout from port %0d over %0d outputs", src, outs.size()));

    for (int i = 0; i < FANOUT_COUNT; i++) run.push_back(fanout_msg(OP_RD_CUR, outs[i % outs.size()]));
    run_and_check(src, run, "unordered requests");

    run.delete();
    for (int i = 0; i < FANOUT_COUNT; i++) begin
      int k = i % FANOUT_DOMAINS;
      run.push_back(fanout_msg(OP_RD_CUR, outs[k], fanout_domain(k)));
    end
    run_and_check(src, run, "ordered requests in four domains");
    end_checks();
  endtask

  // The same with two classes taking turns on the input: requests and
  // responses, each to another output than the last, then each response
  // to the output of the request before it, so that the two queues of one
  // output differ only in class, then with the requests ordered in four
  // domains. The last run mixes requests with data messages of one to four
  // payload flits.
  task test_fab_input_fanout_classes();
    int     src;
    int     outs[$];
    csw_msg run[$];
    start_switch();
    set_sinks(0, 0);
    src = env.rng.below(cfg.num_ports);
    fanout_outputs(src, outs);
    csw_log::note($sformatf("input fanout of two classes from port %0d over %0d outputs", src,
                            outs.size()));

    for (int i = 0; i < FANOUT_COUNT; i++) begin
      int op = (i % 2 == 0) ? OP_RD_CUR : ((i % 4 == 1) ? OP_RSP_I : OP_RSP_S);
      run.push_back(fanout_msg(op, outs[i % outs.size()]));
    end
    run_and_check(src, run, "requests and responses in turn");

    run.delete();
    for (int i = 0; i < FANOUT_COUNT; i++) begin
      int op = (i % 2 == 0) ? OP_RD_CUR : ((i % 4 == 1) ? OP_RSP_I : OP_RSP_S);
      run.push_back(fanout_msg(op, outs[(i / 2) % outs.size()]));
    end
    run_and_check(src, run, "request and response to each output in turn");

    run.delete();
    for (int i = 0; i < FANOUT_COUNT; i++) begin
      int k = (i / 2) % FANOUT_DOMAINS;
      if (i % 2 == 0) run.push_back(fanout_msg(OP_RD_CUR, outs[k], fanout_domain(k)));
      else run.push_back(fanout_msg((i % 4 == 1) ? OP_RSP_I : OP_RSP_S, outs[k]));
    end
    run_and_check(src, run, "ordered requests in four domains and responses in turn");

    run.delete();
    for (int i = 0; i < FANOUT_COUNT; i++) begin
      if (i % 2 == 0) begin
        run.push_back(fanout_msg(OP_RD_CUR, outs[i % outs.size()]));
      end else begin
        csw_msg m = plain_msg(OP_WR_POSTED, outs[i % outs.size()], env.rng.range(1, MAX_PAYLOAD_FLITS));
        m.vc = 0;
        run.push_back(m);
      end
    end
    run_and_check(src, run, "requests and data of one to four payload flits in turn");
    end_checks();
  endtask

  // Two inputs of every group of eight ports
  function void pick_inputs(ref int inputs[$]);
    inputs.delete();
    for (int base = 0; base < cfg.num_ports; base += 8) begin
      int a = base + env.rng.below(8);
      int b = base + (a - base + 1 + env.rng.below(7)) % 8;
      inputs.push_back(a);
      inputs.push_back(b);
    end
  endfunction

  // A random message that no slice handles, to any port
  function csw_msg midflow_msg();
    int     cls = env.rng.below(NUM_CLASSES);
    int     op = env.random_op(cls);
    csw_msg m;
    if (op == OP_RD_SHARED || op == OP_RD_OWN) op = OP_RD_CUR;
    if (op == OP_CMP) op = OP_RSP_S;
    m = plain_msg(op, env.rng.below(cfg.num_ports));
    if ((cls == CLS_REQ || cls == CLS_DAT) && env.rng.chance(30)) begin
      m.hdr.ordered = 1'b1;
      m.hdr.domain = env.rng.below(FANOUT_DOMAINS);
      env.rebuild(m);
    end
    return m;
  endfunction

  // Latest message of each saturating input whose header went on rx
  csw_msg latest[MAX_PORTS];
  csw_msg queued_msgs[MAX_PORTS][$];

  task saturate(int inputs[$], int cycles);
    longint start_flits[MAX_PORTS];
    longint start = env.cycle;
    real    worst = 1.0;
    foreach (inputs[i]) start_flits[inputs[i]] = env.port[inputs[i]].sent_flits;
    repeat (cycles) begin
      foreach (inputs[i]) begin
        int p = inputs[i];
        while (env.port[p].queued() < MIDFLOW_QUEUE) begin
          csw_msg m = midflow_msg();
          env.port[p].send(m);
          queued_msgs[p].push_back(m);
        end
        for (int k = queued_msgs[p].size() - 1; k >= 0; k--) begin
          csw_msg m = queued_msgs[p][k];
          if (m.hdr_cycle < 0) continue;
          if (latest[p] == null || m.hdr_cycle > latest[p].hdr_cycle) latest[p] = m;
          queued_msgs[p].delete(k);
        end
      end
      wait_cycles(1);
    end
    foreach (inputs[i]) begin
      real rate = real'(env.port[inputs[i]].sent_flits - start_flits[inputs[i]]) / real'(env.cycle - start);
      if (rate < worst) worst = rate;
    end
    csw_log::note($sformatf("saturating inputs took at least %0.2f flits per cycle on rx over %0d cycles",
                            worst, env.cycle - start));
  endtask

  // After a reset each input first sends to the queue of its last header
  // before it, the queue whose state the reset must clear. Messages that
  // the sender had not started are never seen by the switch, and they are
  // dropped so that this one goes first.
  function void send_same_queue(int inputs[$]);
    foreach (inputs[i]) begin
      int     p = inputs[i];
      int     op;
      csw_msg m;
      for (int v = 0; v < cfg.num_vcs; v++) env.port[p].pend[v].delete();
      queued_msgs[p].delete();
      if (latest[p] == null) continue;
      case (latest[p].side_cls)
        CLS_REQ: op = OP_RD_CUR;
        CLS_SNP: op = OP_SNP_INV;
        CLS_RSP: op = OP_RSP_I;
        default: op = OP_WR_POSTED;
      endcase
      m = plain_msg(op, int'(latest[p].hdr.dst_id), latest[p].side_cls == CLS_DAT ? 1 : 0);
      env.port[p].send(m);
      latest[p] = null;
    end
  endfunction

  function longint tx_flits_now();
    longint n = 0;
    for (int p = 0; p < cfg.num_ports; p++) n += env.port[p].rcvd_flits;
    return n;
  endfunction

  // Several inputs saturated through the fabric, then in three rounds a
  // link reset of two partners and two block resets, each in a cycle drawn
  // from the seed. A block reset loses every message inside the switch, so
  // nothing may leave on tx from the reset until new traffic is sent, and
  // every message sent afterwards is delivered once.
  task test_fab_reset_midflow();
    int     inputs[$];
    longint rise;
    longint quiet_from;
    longint tx_before;
    start_switch();
    set_sinks(0, 0);
    pick_inputs(inputs);
    csw_log::note($sformatf("reset in mid-flow: %0d saturated inputs, first %0d", inputs.size(),
                            inputs[0]));
    for (int round = 0; round < 3; round++) begin
      int offset = env.rng.range(0, 255);
      saturate(inputs, 200 + offset);
      if (round == 0) begin
        int in_port = inputs[env.rng.below(inputs.size())];
        int out_port = env.rng.below(cfg.num_ports);
        env.port[in_port].partner_down_left = env.rng.range(8, 40);
        env.port[out_port].partner_down_left = env.rng.range(8, 40);
        csw_log::note($sformatf("round %0d: partners of ports %0d and %0d down after %0d cycles",
                                round, in_port, out_port, 200 + offset));
        saturate(inputs, 100);
        continue;
      end
      rise = env.start_reset(env.rng.range(2, 6));
      for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b1;
      send_same_queue(inputs);
      csw_log::note($sformatf("round %0d: block reset after %0d cycles, released in cycle %0d",
                              round, 200 + offset, rise));
      while (env.cycle < rise + 2) wait_cycles(1);
      quiet_from = env.cycle;
      tx_before = tx_flits_now();
      wait_links_up();
      check_errors();
      plan_identity_routes();
      for (int d = 0; d < cfg.num_ports; d++) apb_write(env.reg_route[d], route_plan[d]);
      if (tx_flits_now() != tx_before) begin
        csw_log::error($sformatf("%0d flits on tx between cycle %0d, after the reset, and cycle %0d with nothing sent",
                                 tx_flits_now() - tx_before, quiet_from, env.cycle));
      end
      for (int p = 0; p < cfg.num_ports; p++) env.port[p].hold = 1'b0;
    end
    saturate(inputs, 300);
    end_checks();
  endtask

  // Requests to home from the other ports of src's input element, one at a
  // time from each, until none of theirs has reached a middle element for
  // FILL_QUIET cycles. The element's paths toward home are then full, and
  // each filler's last request waits at the head of its queue.
  task fill_toward(int src, int home);
    csw_msg last[MAX_PORTS];
    longint moved = env.cycle;
    int     base = (src / 8) * 8;
    while (env.cycle - moved < FILL_QUIET && !env.hung) begin
      for (int p = base; p < base + 8; p++) begin
        if (p == src || p == home) continue;
        if (last[p] != null && !csw_fab_paths::hops.exists(last[p].tag)) continue;
        if (last[p] != null) moved = env.cycle;
        last[p] = plain_msg(OP_RD_CUR, home);
        env.port[p].send(last[p]);
      end
      wait_cycles(1);
    end
  endtask

  // A request times out at the head of its queue while every first-stage
  // path toward its egress is full, and the request behind it takes its
  // place at the head. Room comes back at a different cycle in each round,
  // across the tick on which the second request times out, with a third
  // behind it. Each request must leave once, as itself or as its error
  // response (interface specification, Errors), and at least one round
  // must grant the second after the first timed out.
  task test_fab_timeout_grant();
    int     home = cfg.num_ports - 1;
    int     delivered = 0;
    int     answered = 0;
    csw_msg first;
    csw_msg second;
    csw_msg third;
    if (!fabric_present()) return;
    start_switch();
    set_sinks(1, 1);
    env.model.allow_timeout = 1'b1;
    for (int round = 0; round < TIMEOUT_ROUNDS; round++) begin
      int src = env.rng.below(8) + 8 * env.rng.below(middles - 1);
      int offset = round * (TIMEOUT_SPREAD / TIMEOUT_ROUNDS) + env.rng.below(TIMEOUT_SPREAD / TIMEOUT_ROUNDS);
      apb_write(env.reg_head_timeout, 32'h0);
      env.port[home].sink_hold[CLS_REQ] = 1'b1;
      fill_toward(src, home);
      // The fillers' last requests time out
      apb_write(env.reg_head_timeout, 32'h3);
      wait_cycles(100);

      first = plain_msg(OP_RD_CUR, home);
      second = plain_msg(OP_RD_CUR, home);
      third = plain_msg(OP_RD_CUR, home);
      first.vc = 0;
      second.vc = 0;
      third.vc = 0;
      env.port[src].send(first);
      env.port[src].send(second);
      env.port[src].send(third);
      wait_done(first, 400);
      if (first.grp == null || !first.grp.done || first.grp.deliver_port != src) begin
        csw_log::error($sformatf("round %0d: the first request from port %0d was not answered there within 400 cycles",
                                 round, src));
      end
      wait_cycles(offset);
      env.port[home].sink_hold[CLS_REQ] = 1'b0;
      wait_done(second, 400);
      if (second.grp == null || !second.grp.done) begin
        csw_log::error($sformatf("round %0d: the second request neither left nor was answered", round));
      end else if (second.grp.deliver_port == home) begin
        delivered++;
      end else begin
        answered++;
      end
      csw_log::note($sformatf("round %0d: port %0d, room back %0d cycles after the first answer, second request %s",
                              round, src, offset,
                              (second.grp != null && second.grp.done && second.grp.deliver_port == home) ? "delivered" : "answered"));
      drain();
    end
    $display("fabric timeout and grant: second request delivered in %0d rounds, answered in %0d",
             delivered, answered);
    if (delivered == 0) csw_log::error("the second request never reached the held port, so no round tested a grant after the timeout");
    apb_write(env.reg_head_timeout, 32'h0);
    end_checks();
  endtask

  // Latest cycle of a message's last flit on tx, counted from its tail on rx
  function int latency_bound(int payload);
    if (cfg.fabric != 0) return MULTISTAGE_LATENCY + 3 * payload;
    return FLAT_LATENCY + payload;
  endfunction

  // One message at a time, each into an idle switch with every sink ready:
  // a request, a snoop, a response and data of each length, from two ports
  // of every group of eight to outputs in every other group
  task test_latency_lengths();
    int     inputs[$];
    int     ops[7] = '{OP_RD_CUR, OP_SNP_INV, OP_RSP_I, OP_WR_POSTED, OP_WR_POSTED, OP_WR_POSTED,
                       OP_WR_POSTED};
    int     worst = 0;
    int     late = 0;
    int     early = 0;
    int     checked = 0;
    start_switch();
    set_sinks(0, 0);
    pick_inputs(inputs);
    foreach (inputs[i]) begin
      for (int k = 0; k < 7; k++) begin
        int     payload = (k < 3) ? 0 : k - 2;
        int     dst = (inputs[i] + 8 * (1 + k % 3) + k) % cfg.num_ports;
        int     took;
        csw_msg m;
        if (dst == inputs[i]) dst = (dst + 1) % cfg.num_ports;
        m = plain_msg(ops[k], dst, payload);
        env.port[inputs[i]].send(m);
        drain();
        if (m.grp == null || !m.grp.done || m.grp.lost) begin
          csw_log::error($sformatf("latency: tag %0d from port %0d to port %0d not delivered", m.tag,
                                   inputs[i], dst));
          continue;
        end
        took = int'(m.grp.deliver_cycle - m.tail_cycle);
        checked++;
        if (took - latency_bound(payload) > worst) worst = took - latency_bound(payload);
        if (took > latency_bound(payload)) begin
          late++;
          csw_log::error($sformatf("latency: %s with %0d payload flits from port %0d to port %0d took %0d cycles from its tail to its last flit, at most %0d at zero load",
                                   op_name(ops[k]), payload, inputs[i], dst, took,
                                   latency_bound(payload)));
        end else if (took < latency_bound(payload)) begin
          early++;
        end
      end
    end
    $display("PERF zero-load latency by length build %s: %0d messages, %0d later than the specification's figure, %0d earlier, worst %0d cycles past it",
             cfg.name, checked, late, early, worst);
    end_checks();
  endtask

  task run_test(string name);
    case (name)
      "fab_input_fanout":         test_fab_input_fanout();
      "fab_input_fanout_classes": test_fab_input_fanout_classes();
      "fab_reset_midflow":        test_fab_reset_midflow();
      "fab_timeout_grant":        test_fab_timeout_grant();
      "latency_lengths":          test_latency_lengths();
      default:                    super.run_test(name);
    endcase
  endtask
endclass
