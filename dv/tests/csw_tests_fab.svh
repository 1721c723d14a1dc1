// Tests of the multistage fabric: middle-element fences, all pairs, fenced load

// Cycles from the end of the fence write to the empty bit, while the
// element's outputs find downstream room
localparam int FENCE_EMPTY_BOUND = 528;

// Cycles from the last delivery of a message that may have crossed a fenced
// element to its empty bit: credits back, status registered, and the read
localparam int EMPTY_AFTER_DRAIN = 32;

// A blocked home holds up only its own requests (interface specification,
// Performance): after each port sends its first requests to the blocked port
// and the settling time, every other egress port presents at least this many
// request flits per cycle, over any window
localparam int BLOCKED_HOME_FIRST_REQUESTS = 8;
localparam int BLOCKED_HOME_SETTLE = 2000;
localparam int BLOCKED_HOME_WINDOW = 2000;
localparam real BLOCKED_HOME_REQ_RATE = 0.4;

// Cycles this test allows a snoop, response or data message to or from the
// blocked port, as protected_pool does
localparam int BLOCKED_HOME_OTHER_LATENCY = 200;

// A deeper burst to the blocked port than its request VCs can hold on the
// way in and the fabric and egress take. A request that the switch accepted
// for another port must still be delivered within this test's bound, and
// every other egress must carry requests in each window.
localparam int BLOCKED_DEEP_FIRST_REQUESTS = 24;
localparam int BLOCKED_DEEP_SETTLE = 1000;
localparam int BLOCKED_DEEP_MEASURE = 2000;
localparam int BLOCKED_DEEP_WINDOW = 500;
localparam int BLOCKED_DEEP_LATENCY = 2000;

import "DPI-C" function int csw_reg_fence();
import "DPI-C" function int csw_reg_fence_empty();

// Elements and inputs that each tagged header passed, in order
class csw_fab_paths;
  static string hops[int][$];
  static longint first_at[int];

  static function void seen(string element, int input_index, flit_t data);
    int tag = flit_tag(data);
    if (tag == 0) return;
    if (!hops.exists(tag)) first_at[tag] = csw_log::cycle;
    hops[tag].push_back($sformatf("%s.%0d", element, input_index));
  endfunction

  // First element input of the tag, which names its stage-one path among
  // the messages of one input element
  static function string first_hop(int tag);
    if (!hops.exists(tag)) return "";
    return hops[tag][0];
  endfunction

  static function string path_of(int tag);
    string path = "";
    if (!hops.exists(tag)) return "";
    foreach (hops[tag][i]) path = {path, " ", hops[tag][i]};
    return path;
  endfunction
endclass

class csw_tests_fab extends csw_tests;

  int    middles;
  int    reg_fence;
  int    reg_fence_empty;
  int    empty_bound;

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
    middles = (cfg.fabric != 0) ? cfg.num_ports / 8 : 0;
    reg_fence = csw_reg_fence();
    reg_fence_empty = csw_reg_fence_empty();
    empty_bound = FENCE_EMPTY_BOUND;
  endfunction

  // A fabric test that cannot run fails
  function bit fabric_present();
    if (middles == 0) begin
      csw_log::error("this test needs the multistage fabric (FABRIC = 1)");
      return 1'b0;
    end
    if (reg_fence < 0 || reg_fence_empty < 0) begin
      csw_log::error("the register header has no fence or empty register");
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function logic [31:0] all_middles();
    return (32'h1 << middles) - 1;
  endfunction

  // Fence write; returns the first cycle in which it holds
  task set_fence(logic [31:0] mask, output longint from);
    csw_apb_req r = env.apb.push(1'b1, reg_fence, mask);
    while (!r.done) @(posedge vif.clk);
    if (r.slverr) csw_log::error($sformatf("fence write %08h answered with an error", mask));
    from = r.done_cycle + 1;
  endtask

  // Empty bits read at the cycle the access completes
  task read_empty(output logic [31:0] value, output longint at);
    csw_apb_req r = env.apb.push(1'b0, reg_fence_empty, '0);
    while (!r.done) @(posedge vif.clk);
    if (r.slverr) csw_log::error("read of the empty bits answered with an error");
    value = r.rdata;
    at = r.done_cycle;
  endtask

  // The empty bits of mask must all be set by cycle deadline
  task expect_empty(logic [31:0] mask, longint from, longint deadline, string what);
    logic [31:0] value;
    longint      at;
    do read_empty(value, at); while ((value & mask) != mask && at <= deadline && !env.hung);
    if ((value & mask) != mask) begin
      csw_log::error($sformatf("%s: empty bits %0h of %0h still clear %0d cycles after cycle %0d, bound %0d",
                               what, ~value & mask, mask, at - from, from, deadline - from));
    end else begin
      csw_log::note($sformatf("%s: empty within %0d cycles", what, at - from));
    end
  endtask

  // Ordered domains busy on every port, a few destinations, slow sinks
  task start_ordered_traffic(int dests, int ordered_pct);
    plan_random_routes(0);
    start_switch(1'b0);
    set_stalls(10, 4);
    set_sinks(10, 4);
    env.gen_dst_ids.delete();
    for (int d = 0; d < dests; d++) env.gen_dst_ids.push_back(env.rng.below(NODE_SWITCH));
    env.gen_ordered_pct = ordered_pct;
    env.gen_poison_pct = 2;
    env.gen_rate = 45;
    env.gen_on = 1'b1;
  endtask

  // Each middle element fenced in turn under random ordered traffic
  task test_fab_fence_each();
    longint from;
    logic [31:0] value;
    longint at;
    if (!fabric_present()) return;
    start_ordered_traffic(12, 60);
    wait_cycles(400);
    for (int m = 0; m < middles; m++) begin
      set_fence(32'h1 << m, from);
      // No new traffic and sinks that keep up while the element drains, so
      // that the bound applies
      env.gen_on = 1'b0;
      set_sinks(0, 0);
      expect_fenced_empty(m, from, $sformatf("middle %0d fenced under traffic", m));
      set_sinks(10, 4);
      env.gen_on = 1'b1;
      // Nothing enters a fenced element
      for (int i = 0; i < 8; i++) begin
        wait_cycles(env.rng.range(20, 60));
        read_empty(value, at);
        if (!value[m]) csw_log::error($sformatf("middle %0d not empty at cycle %0d while fenced", m, at));
      end
      set_fence(32'h0, from);
      wait_cycles(env.rng.range(100, 300));
    end
    end_checks();
  endtask

  // Cycle by which every message whose header was sent before cycle c has
  // left the switch
  task wait_sent_before(longint c, output longint done_at);
    int waited = 0;
    bit open;
    do begin
      open = 1'b0;
      foreach (env.model.by_tag[tag]) begin
        csw_group g = env.model.by_tag[tag];
        if (g.msg.hdr_cycle >= 0 && g.msg.hdr_cycle < c && !g.done) begin
          open = 1'b1;
          break;
        end
      end
      if (open) wait_cycles(4);
      waited += 4;
    end while (open && waited < 40000 && !env.hung);
    done_at = env.cycle;
  endtask

  // Each cycle a fenced element waits for downstream room adds to the bound,
  // so its empty bit must rise by the later of the bound and the delivery of
  // every message that may have entered it
  task expect_fenced_empty(int m, longint from, string what);
    longint done_at;
    longint deadline;
    wait_sent_before(from, done_at);
    deadline = from + empty_bound;
    if (done_at + EMPTY_AFTER_DRAIN > deadline) deadline = done_at + EMPTY_AFTER_DRAIN;
    expect_empty(32'h1 << m, from, deadline, what);
  endtask

  // Ordered messages of a few domains from every port to one port, about
  // flits flits in all
  task send_ordered_to(int target, int flits);
    while (flits > 0) begin
      int     cls = env.rng.chance(60) ? CLS_DAT : CLS_REQ;
      csw_msg msg = env.make_msg(env.random_op(cls), target);
      msg.hdr.ordered = 1'b1;
      msg.hdr.domain = env.rng.below(4);
      msg.hdr.poison = 1'b0;
      env.rebuild(msg);
      env.port[env.rng.below(cfg.num_ports)].send(msg);
      flits -= int'(msg.hdr.len) + 1;
    end
  endtask

  // Fence each middle element in turn while a blocked egress holds ordered
  // domains inside it, with more of their messages waiting at the ingress.
  // The blocked port takes more flits than its egress buffer and the whole
  // output element hold, so the rest backs up into the middle elements.
  task test_fab_fence_stuck();
    longint      from;
    logic [31:0] value;
    longint      at;
    int          target;
    plan_identity_routes();
    if (!fabric_present()) return;
    start_switch(1'b0);
    set_sinks(4, 2);
    for (int m = 0; m < middles; m++) begin
      target = env.rng.below(cfg.num_ports);
      env.port[target].sink_blocked = 1'b1;
      send_ordered_to(target, 64 * 10 + 16 * cfg.num_ports);
      wait_cycles(800);
      read_empty(value, at);
      if (value[m]) begin
        csw_log::error($sformatf("middle %0d holds no flit behind blocked port %0d, so the test did not reach its case",
                                 m, target));
      end
      set_fence(32'h1 << m, from);
      send_ordered_to(target, 8 * cfg.num_ports);
      wait_cycles(200);
      read_empty(value, at);
      if (value[m]) csw_log::error($sformatf("middle %0d empty while its egress is blocked", m));
      env.port[target].sink_blocked = 1'b0;
      set_sinks(0, 0);
      expect_fenced_empty(m, from, $sformatf("middle %0d fenced behind blocked port %0d", m, target));
      drain();
      set_fence(32'h0, from);
      set_sinks(4, 2);
    end
    end_checks();
  endtask

  // Distinct paths each (source, destination) pair has taken so far
  function int count_paths(ref int fewest_src, ref int fewest_dst);
    bit seen[string];
    int count[int];
    int fewest = NUM_PATHS + 1;
    foreach (env.model.by_tag[tag]) begin
      csw_group g = env.model.by_tag[tag];
      string    path;
      int       pair;
      if (!g.done || g.lost || g.deliver_port < 0) continue;
      path = csw_fab_paths::path_of(tag);
      if (path == "") continue;
      pair = g.msg.src_port * MAX_PORTS + g.deliver_port;
      if (seen.exists($sformatf("%0d%s", pair, path))) continue;
      seen[$sformatf("%0d%s", pair, path)] = 1'b1;
      if (count.exists(pair)) count[pair]++;
      else count[pair] = 1;
    end
    for (int s = 0; s < cfg.num_ports; s++) begin
      for (int d = 0; d < cfg.num_ports; d++) begin
        int n = count.exists(s * MAX_PORTS + d) ? count[s*MAX_PORTS+d] : 0;
        if (n < fewest) begin
          fewest = n;
          fewest_src = s;
          fewest_dst = d;
        end
      end
    end
    return fewest;
  endfunction

  // Every source to every destination, unfenced and with each middle fenced,
  // until every pair has taken each of its paths
  task test_fab_all_pairs();
    longint from;
    int     fewest;
    int     src;
    int     dst;
    int     rounds;
    if (!fabric_present()) return;
    start_switch();
    set_sinks(6, 3);
    set_stalls(10, 4);
    for (int phase = 0; phase <= middles; phase++) begin
      set_fence(phase == 0 ? 32'h0 : 32'h1 << (phase - 1), from);
      for (int round = 0; round < 2; round++) send_all_pairs();
    end
    set_fence(32'h0, from);
    fewest = count_paths(src, dst);
    rounds = 0;
    while (fewest < NUM_PATHS && rounds < 24) begin
      send_all_pairs();
      fewest = count_paths(src, dst);
      rounds++;
    end
    $display("all pairs: at least %0d distinct paths per pair after %0d extra rounds (fewest: port %0d to %0d)",
             fewest, rounds, src, dst);
    if (fewest < NUM_PATHS) begin
      csw_log::error($sformatf("port %0d to port %0d took %0d of its %0d paths", src, dst, fewest,
                               NUM_PATHS));
    end
    end_checks();
  endtask

  task send_all_pairs();
    for (int src = 0; src < cfg.num_ports; src++) begin
      for (int dst = 0; dst < cfg.num_ports; dst++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          csw_msg msg = env.make_msg(env.random_op(cls), dst);
          if (cls == CLS_SNP && msg.hdr.opcode == OP_BI_SNP) msg.hdr.opcode = OP_SNP_INV;
          msg.hdr.poison = 1'b0;
          msg.hdr.ordered = env.rng.chance(30);
          env.rebuild(msg);
          env.port[src].send(msg);
        end
      end
    end
    drain(60000);
  endtask

  // Fence and empty registers through the C header
  task test_fab_fence_regs();
    logic [31:0] value;
    longint      at;
    longint      from;
    if (!fabric_present()) return;
    wait_links_up();
    apb_expect(reg_fence, 32'h0, '1, "fence reset");
    read_empty(value, at);
    if (value !== all_middles()) begin
      csw_log::error($sformatf("empty bits %08h in an idle switch, expected %08h", value,
                               all_middles()));
    end
    for (int i = 0; i < 6; i++) begin
      logic [31:0] pattern = env.rng.next();
      set_fence(pattern, from);
      apb_expect(reg_fence, pattern, all_middles(), "fence read back");
      apb_expect(reg_fence, 32'h0, ~all_middles(), "fence bits beyond the middle elements");
    end
    set_fence(all_middles(), from);
    apb_write(reg_fence_empty, 32'h0);
    read_empty(value, at);
    if (value !== all_middles()) begin
      csw_log::error($sformatf("empty bits %08h after a write to them, expected %08h", value,
                               all_middles()));
    end
    set_fence(32'h0, from);
    // Only the two fence registers are mapped
    apb_read(reg_fence_empty + 4, value, 1'b1);
    apb_read(reg_fence_empty + 8, value, 1'b1);
    plan_identity_routes();
    program_routes();
    for (int i = 0; i < 40; i++) begin
      env.port[i % cfg.num_ports].send(env.make_msg(env.random_op(i % 4), (i * 5) % cfg.num_ports));
    end
    end_checks();
    read_empty(value, at);
    if (value !== all_middles()) begin
      csw_log::error($sformatf("empty bits %08h after the drain, expected %08h", value,
                               all_middles()));
    end
  endtask

  // Accepted load with one middle element fenced, against the unfenced load
  task measure_load(int cycles, output real percent);
    longint start_flits = 0;
    longint end_flits = 0;
    longint start_cycle = env.cycle;
    for (int p = 0; p < cfg.num_ports; p++) start_flits += env.port[p].rcvd_flits;
    wait_cycles(cycles);
    for (int p = 0; p < cfg.num_ports; p++) end_flits += env.port[p].rcvd_flits;
    percent = 100.0 * real'(end_flits - start_flits) /
        real'((env.cycle - start_cycle) * cfg.num_ports);
  endtask

  task test_perf_fenced();
    real    open_load;
    real    fenced_load;
    real    ratio;
    bit     pooling;
    longint from;
    if (!fabric_present()) return;
    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    for (int d = 0; d < cfg.num_ports; d++) env.gen_dst_ids.push_back(d);
    env.gen_rate = 100;
    env.gen_max_queue = 24;
    env.gen_ordered_pct = 0;
    env.gen_poison_pct = 0;
    env.gen_on = 1'b1;
    wait_cycles(500);
    measure_load(3000, open_load);
    set_fence(32'h1, from);
    wait_cycles(500);
    measure_load(3000, fenced_load);
    ratio = 100.0 * fenced_load / open_load;
    // The target is the pooling build's, other multistage builds report
    pooling = cfg.num_ports == 32 && cfg.vcs_per_class == 2 && cfg.flit_w == 256;
    perf_row($sformatf("Accepted load, same traffic, one of %0d middle elements fenced, against unfenced",
                       middles),
             $sformatf("%0.1f%% (%0.1f%% of %0.1f%%)", ratio, fenced_load, open_load),
             pooling ? "at least 70%" : "none set");
    if (pooling && ratio < 70.0) begin
      csw_log::error($sformatf("fenced load %0.1f%% of unfenced, target at least 70%%", ratio));
    end
    env.gen_on = 1'b0;
    drain();
    set_fence(32'h0, from);
    end_checks();
  endtask

  // Single-flit requests at the full rx rate from every port but the home,
  // uniform over the other ports, and a light stream of the other classes
  // into the home and out of it
  task blocked_home_step(int home, ref csw_msg watched[$]);
    for (int p = 0; p < cfg.num_ports; p++) begin
      int requests = 0;
      for (int v = 0; v < cfg.vcs_per_class; v++) requests += env.port[p].pend[cfg.gvc(CLS_REQ, v)].size();
      if (p != home && requests < 4) begin
        int dst = env.rng.below(cfg.num_ports - 2);
        if (dst >= (p < home ? p : home)) dst++;
        if (dst >= (p < home ? home : p)) dst++;
        env.port[p].send(plain_msg(OP_RD_CUR, dst));
      end
      if (p != home && p < 4 && env.port[p].queued() < 8 && env.rng.chance(5)) begin
        int     cls = 1 + env.rng.below(3);
        csw_msg m = plain_msg(env.random_op(cls), home, cls == CLS_DAT ? 1 : -1);
        env.port[p].send(m);
        watched.push_back(m);
      end
      if (p == home && env.port[p].queued() < 4 && env.rng.chance(5)) begin
        csw_msg m = plain_msg(env.rng.chance(50) ? OP_CMP : OP_CMP_DATA, env.rng.below(home));
        env.port[p].send(m);
        watched.push_back(m);
      end
    end
  endtask

  // Snoops, responses and data to or from the blocked port must keep moving
  function int late_others(int home, ref csw_msg watched[$]);
    int late = 0;
    for (int i = watched.size() - 1; i >= 0; i--) begin
      csw_msg m = watched[i];
      if (m.grp != null && m.grp.done) begin
        watched.delete(i);
      end else if (m.hdr_cycle >= 0 && m.hdr_cycle + BLOCKED_HOME_OTHER_LATENCY < env.cycle) begin
        csw_log::error($sformatf("%s port %0d to node %0d not delivered %0d cycles after its header (cycle %0d): tag %0d %s",
                                 m.src_port == home ? "completion from the blocked home on" : "message to the blocked home from",
                                 m.src_port, m.hdr.dst_id, BLOCKED_HOME_OTHER_LATENCY, m.hdr_cycle, m.tag,
                                 hdr_str(m.hdr)));
        watched.delete(i);
        late++;
      end
    end
    return late;
  endfunction

  // One port takes no request for the whole run while every other port
  // sends its first requests there and then uniform requests to the rest.
  // Every other egress must keep the specification's request rate over any
  // window, and once the hold ends every message is delivered exactly once.
  task test_fab_blocked_home();
    int     home = cfg.num_ports - 1;
    int     measure = 2 * BLOCKED_HOME_WINDOW;
    int     late = 0;
    longint first_cycle;
    longint count[][];
    real    worst = 1.0e9;
    int     worst_port = -1;
    longint worst_from = -1;
    csw_msg watched[$];
    if (!fabric_present()) return;
    env.port[home].sink_hold[CLS_REQ] = 1'b1;
    start_switch();
    set_sinks(0, 0);
    // Completions wait for the filter's sweep after reset
    if (cfg.filter_present) wait_init_done();

    // The first requests go to the blocked port
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == home) continue;
      for (int k = 0; k < BLOCKED_HOME_FIRST_REQUESTS; k++) env.port[p].send(plain_msg(OP_RD_CUR, home));
    end
    first_cycle = -1;
    while (first_cycle < 0 && !env.hung) begin
      foreach (env.model.by_tag[tag]) begin
        csw_group g = env.model.by_tag[tag];
        if (int'(g.msg.hdr.dst_id) == home && g.msg.side_cls == CLS_REQ &&
            (first_cycle < 0 || g.msg.hdr_cycle < first_cycle)) first_cycle = g.msg.hdr_cycle;
      end
      blocked_home_step(home, watched);
      wait_cycles(1);
    end
    while (env.cycle < first_cycle + BLOCKED_HOME_SETTLE) begin
      blocked_home_step(home, watched);
      wait_cycles(1);
      late += late_others(home, watched);
    end

    // Request flits on every tx, cycle by cycle
    count = new[cfg.num_ports];
    foreach (count[p]) count[p] = new[measure + 1];
    for (int c = 0; c <= measure; c++) begin
      for (int p = 0; p < cfg.num_ports; p++) count[p][c] = env.port[p].rcvd_cls_flits[CLS_REQ];
      if (c == measure) break;
      blocked_home_step(home, watched);
      wait_cycles(1);
      late += late_others(home, watched);
    end
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == home) continue;
      for (int c = 0; c + BLOCKED_HOME_WINDOW <= measure; c++) begin
        real rate = real'(count[p][c+BLOCKED_HOME_WINDOW] - count[p][c]) / real'(BLOCKED_HOME_WINDOW);
        if (rate < worst) begin
          worst = rate;
          worst_port = p;
          worst_from = env.cycle - measure + c;
        end
      end
    end
    $display("PERF blocked home build %s port %0d: fewest request flits per cycle on another tx over %0d cycles %0.2f (port %0d from cycle %0d), check at least %0.2f; %0d messages to or from it late",
             cfg.name, home, BLOCKED_HOME_WINDOW, worst, worst_port, worst_from, BLOCKED_HOME_REQ_RATE, late);
    if (worst < BLOCKED_HOME_REQ_RATE) begin
      csw_log::error($sformatf("port %0d presented %0.2f request flits per cycle from cycle %0d while port %0d takes none, expected at least %0.2f",
                               worst_port, worst, worst_from, home, BLOCKED_HOME_REQ_RATE));
    end

    // Lift the hold: every message is delivered exactly once
    env.port[home].sink_hold[CLS_REQ] = 1'b0;
    end_checks();
  endtask

  // Requests accepted on rx for a port other than the blocked one and not
  // delivered within the bound
  function int stuck_requests(int home, ref bit shown[int]);
    int stuck = 0;
    foreach (env.model.by_tag[tag]) begin
      csw_group g = env.model.by_tag[tag];
      if (g.done || g.msg.side_cls != CLS_REQ || int'(g.msg.hdr.dst_id) == home) continue;
      if (g.msg.hdr_cycle < 0 || g.msg.hdr_cycle + BLOCKED_DEEP_LATENCY >= env.cycle) continue;
      stuck++;
      if (!shown.exists(tag) && shown.size() < 8) begin
        shown[tag] = 1'b1;
        csw_log::error($sformatf("request from port %0d to port %0d accepted in cycle %0d and not delivered %0d cycles later, while port %0d takes no request: tag %0d",
                                 g.msg.src_port, g.msg.hdr.dst_id, g.msg.hdr_cycle, BLOCKED_DEEP_LATENCY,
                                 home, tag));
      end
    end
    return stuck;
  endfunction

  // The blocked-home traffic with 24 first requests a port instead of 8. A
  // blocked destination may hold up only its own requests and the request
  // VCs of an ingress whose buffer its requests filled (interface
  // specification, Performance). 24 single-flit requests are fewer than the
  // general pool and a request VC's dedicated credits hold, so no ingress is
  // filled and no request for another port may wait for the blocked one.
  task test_fab_blocked_deep();
    int     home = cfg.num_ports - 1;
    int     late = 0;
    int     stuck = 0;
    int     windows;
    int     empty_windows = 0;
    longint start_cycle;
    longint count[][];
    real    worst = 1.0e9;
    int     worst_port = -1;
    int     no_credit[];
    bit     shown[int];
    csw_msg watched[$];
    if (!fabric_present()) return;
    env.port[home].sink_hold[CLS_REQ] = 1'b1;
    start_switch();
    set_sinks(0, 0);
    // Completions wait for the filter's sweep after reset
    if (cfg.filter_present) wait_init_done();
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == home) continue;
      for (int k = 0; k < BLOCKED_DEEP_FIRST_REQUESTS; k++) env.port[p].send(plain_msg(OP_RD_CUR, home));
    end
    start_cycle = env.cycle;
    while (env.cycle < start_cycle + BLOCKED_DEEP_SETTLE && !env.hung) begin
      blocked_home_step(home, watched);
      wait_cycles(1);
      late += late_others(home, watched);
      if (env.cycle % 50 == 0) stuck += stuck_requests(home, shown);
    end

    // Request flits on every tx, and partners left without request credit
    windows = BLOCKED_DEEP_MEASURE / BLOCKED_DEEP_WINDOW;
    count = new[cfg.num_ports];
    no_credit = new[cfg.num_ports];
    foreach (count[p]) count[p] = new[windows + 1];
    for (int c = 0; c <= BLOCKED_DEEP_MEASURE; c++) begin
      if (c % BLOCKED_DEEP_WINDOW == 0) begin
        for (int p = 0; p < cfg.num_ports; p++) count[p][c / BLOCKED_DEEP_WINDOW] = env.port[p].rcvd_cls_flits[CLS_REQ];
      end
      if (c == BLOCKED_DEEP_MEASURE) break;
      for (int p = 0; p < cfg.num_ports; p++) begin
        bit any = env.port[p].gen_held > 0;
        for (int v = 0; v < cfg.vcs_per_class; v++) any |= env.port[p].ded_held[cfg.gvc(CLS_REQ, v)] > 0;
        if (!any) no_credit[p]++;
      end
      blocked_home_step(home, watched);
      wait_cycles(1);
      late += late_others(home, watched);
      if (env.cycle % 50 == 0) stuck += stuck_requests(home, shown);
    end
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == home) continue;
      for (int w = 0; w < windows; w++) begin
        real rate = real'(count[p][w+1] - count[p][w]) / real'(BLOCKED_DEEP_WINDOW);
        if (rate < worst) begin
          worst = rate;
          worst_port = p;
        end
        if (count[p][w+1] == count[p][w]) begin
          empty_windows++;
          if (empty_windows <= 8) begin
            csw_log::error($sformatf("port %0d received no request in cycles %0d to %0d while port %0d takes none",
                                     p, env.cycle - BLOCKED_DEEP_MEASURE + w * BLOCKED_DEEP_WINDOW,
                                     env.cycle - BLOCKED_DEEP_MEASURE + (w + 1) * BLOCKED_DEEP_WINDOW, home));
          end
        end
      end
    end
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p != home && no_credit[p] > 0) begin
        $display("BLOCKED deep: port %0d rx partner held no request credit in %0d of %0d cycles", p,
                 no_credit[p], BLOCKED_DEEP_MEASURE);
      end
    end
    $display("PERF blocked home, %0d first requests a port, build %s port %0d: fewest request flits per cycle on another tx over %0d cycles %0.2f (port %0d); %0d windows without a request, %0d request checks past %0d cycles, %0d messages to or from it late",
             BLOCKED_DEEP_FIRST_REQUESTS, cfg.name, home, BLOCKED_DEEP_WINDOW, worst, worst_port,
             empty_windows, stuck, BLOCKED_DEEP_LATENCY, late);

    // Lift the hold: every message is delivered exactly once
    env.port[home].sink_hold[CLS_REQ] = 1'b0;
    end_checks();
  endtask

  task run_test(string name);
    case (name)
      "fab_blocked_home": test_fab_blocked_home();
      "fab_blocked_deep": test_fab_blocked_deep();
      "fab_fence_each":  test_fab_fence_each();
      "fab_fence_stuck": test_fab_fence_stuck();
      "fab_all_pairs":   test_fab_all_pairs();
      "fab_fence_regs":  test_fab_fence_regs();
      "perf_fenced":     test_perf_fenced();
      default:           super.run_test(name);
    endcase
  endtask
endclass
