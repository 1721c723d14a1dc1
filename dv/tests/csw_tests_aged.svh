// Waits of aged heads: an ordered head for its middle path in the first
// stage, a snoop or request at a flooded egress, and a request at a port
// with a slow partner

// An ordered head older than AGE_LIMIT, pinned to its domain's middle path
// and with room there whenever the path moves no message, is granted onto
// the path within this many cycles of the first cycle in which it is older
// than the limit (interface specification, Where requests meet)
localparam int AGED_PATH_BOUND = 8 * 6 * 9;

// AGE_LIMIT of the aged-wait test, in ticks of 16 cycles
localparam int AGED_WAIT_LIMIT = 2;
localparam int AGE_TICK = 16;

// Latest cycle, counted from the request's flit on rx, in which its head can
// first be older than the limit: routed in the next cycle, at its queue head
// in the one after, aged one cycle after the tick that takes it past the
// limit
localparam int AGED_FROM_RX = 2 + (AGED_WAIT_LIMIT + 1) * AGE_TICK + 1;

// A head granted in stage one in cycle g is on its middle element's input in
// cycle g + 2 (the fabric's zero-load latency table)
localparam int GRANT_TO_MIDDLE = 2;

// Cycles between the messages of a stream that keeps its domain in flight
// while another port looks for the same path
localparam int AGED_SLOW_GAP = 12;

// Period of a path kept busy by pinned five-flit messages: five flits and a
// cycle in which the next pinned head is picked. The request's own rx port
// streams at the same period, so its idle cycle keeps its place against the
// path's.
localparam int AGED_PERIOD = MAX_MSG_FLITS + 1;

// One round for each place of the rx port's idle cycle against the path's
localparam int AGED_ROUNDS = AGED_PERIOD;

// Bound on the grant of a head older than AGE_LIMIT, however its rx port
// and egress are kept busy by other messages: the specification's figure
// for the flat crossbar (Where requests meet), which the aged-class test
// also holds the multistage fabric to
function automatic int aged_class_bound(int ports);
  return ports * 5 * (ports + 1);
endfunction

// Cycles of flood before the aged-class test sends its head, and the
// messages each flooding port keeps queued
localparam int AGED_CLASS_START = 200;
localparam int AGED_CLASS_QUEUE = 4;

// AGE_LIMIT of the aged-class test is drawn from these ticks
localparam int AGED_CLASS_LIMIT_MIN = 1;
localparam int AGED_CLASS_LIMIT_MAX = 4;

// From the grant to the head on tx: the crossing of the fabric and one
// round of the default class weights (16 flits) at the egress
localparam int AGED_CLASS_TX = 40;

// A head that misses its bound is watched this many bounds more while the
// flood lasts, so that its wait is measured, and then the flood stops
localparam int AGED_CLASS_WATCH = 2;

// Request behind a slow partner: the partner returns one credit every
// HOLD_GAP cycles, and AGE_LIMIT is HOLD_AGE_TICKS
localparam int HOLD_GAP = 12;
localparam int HOLD_AGE_TICKS = 2;
localparam int HOLD_ROUNDS = 3;
localparam int HOLD_SETTLE = 300;

// Sum of the class weights at the reset value of CLASS_WEIGHT
localparam int HOLD_WEIGHT_SUM = 16;

class csw_tests_aged extends csw_tests_fence;

  // Five-flit data streams, per source port: two messages queued (gap 0),
  // or one message every gap cycles
  bit     stream_on[MAX_PORTS];
  int     stream_gap[MAX_PORTS];
  int     stream_dst[MAX_PORTS];
  int     stream_domain[MAX_PORTS];
  longint stream_last[MAX_PORTS];
  csw_msg stream_sent[MAX_PORTS][$];

  // Requests of the waiting domain, in order
  csw_msg requests[$];

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  // Data messages of a port's stream still at its sender
  function int stream_waiting(int src);
    int count = 0;
    for (int v = 0; v < cfg.vcs_per_class; v++) begin
      int g = cfg.gvc(CLS_DAT, v);
      count += env.port[src].pend[g].size() + (env.port[src].cur[g] != null);
    end
    return count;
  endfunction

  function void feed_streams();
    for (int p = 0; p < cfg.num_ports; p++) begin
      csw_msg m;
      if (!stream_on[p]) continue;
      if (stream_gap[p] != 0 &&
          (stream_waiting(p) != 0 || env.cycle < stream_last[p] + stream_gap[p])) continue;
      if (stream_gap[p] == 0 && stream_waiting(p) >= 2) continue;
      if (stream_domain[p] >= 0) begin
        m = ordered_msg(env.random_op(CLS_DAT), stream_dst[p], stream_domain[p], MAX_PAYLOAD_FLITS);
      end else begin
        // One VC, so that the sender never interleaves two messages
        m = plain_msg(env.random_op(CLS_DAT), stream_dst[p], MAX_PAYLOAD_FLITS);
        m.vc = 0;
      end
      env.port[p].send(m);
      stream_sent[p].push_back(m);
      stream_last[p] = env.cycle;
    end
  endfunction

  task stream_cycles(int n);
    repeat (n) begin
      feed_streams();
      wait_cycles(1);
    end
  endtask

  function bit stream_done(int src);
    for (int i = 0; i < stream_sent[src].size(); i++) begin
      if (stream_sent[src][i].grp == null || !stream_sent[src][i].grp.done) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Stop a stream and wait until its domain has drained
  task stop_stream(int src, int limit = 3000);
    int waited = 0;
    stream_on[src] = 1'b0;
    while (!stream_done(src) && waited < limit && !env.hung) begin
      stream_cycles(1);
      waited++;
    end
    if (!stream_done(src)) begin
      csw_log::error($sformatf("stream of port %0d not delivered %0d cycles after it stopped", src,
                               limit));
    end
  endtask

  task wait_first_hop(csw_msg m, int limit, output bit seen);
    int waited = 0;
    while (csw_fab_paths::first_hop(m.tag) == "" && waited < limit && !env.hung) begin
      stream_cycles(1);
      waited++;
    end
    seen = csw_fab_paths::first_hop(m.tag) != "";
  endtask

  // A slow ordered stream from src, started afresh until its first message
  // takes the path want. Each start is granted one path further on by the
  // input's round robin, so a few turns over the eight paths reach it.
  task pin_stream(int src, int dst, int domain, string want, output bit pinned);
    bit seen;
    pinned = 1'b0;
    stream_dst[src] = dst;
    stream_domain[src] = domain;
    stream_gap[src] = AGED_SLOW_GAP;
    for (int attempt = 0; attempt < 4 * NUM_PATHS && !pinned && !env.hung; attempt++) begin
      int     start = stream_sent[src].size();
      csw_msg first;
      stream_on[src] = 1'b1;
      while (stream_sent[src].size() == start && !env.hung) stream_cycles(1);
      first = stream_sent[src][start];
      wait_first_hop(first, 500, seen);
      if (!seen) begin
        csw_log::error($sformatf("message tag %0d of port %0d reached no middle element", first.tag,
                                 src));
        return;
      end
      if (csw_fab_paths::first_hop(first.tag) == want) begin
        pinned = 1'b1;
        csw_log::note($sformatf("port %0d domain %0d on path %s after %0d starts", src, domain,
                                want, attempt + 1));
      end else begin
        stop_stream(src);
        stream_cycles(4);
      end
    end
  endtask

  // Middle-element inputs carry each message's flits on consecutive cycles
  // from its header, so the headers give the cycles in which a stream keeps
  // its path busy
  function bit covers(csw_msg m, string path, longint cycle);
    if (!csw_fab_paths::first_at.exists(m.tag)) return 1'b0;
    if (path != "" && csw_fab_paths::first_hop(m.tag) != path) return 1'b0;
    return cycle >= csw_fab_paths::first_at[m.tag] &&
        cycle < csw_fab_paths::first_at[m.tag] + m.flit.size();
  endfunction

  // A stream's recent messages, or the requests when src is -1
  function bit busy_at(int src, string path, longint cycle);
    if (src < 0) begin
      foreach (requests[i]) if (covers(requests[i], path, cycle)) return 1'b1;
      return 1'b0;
    end
    for (int i = stream_sent[src].size() - 1; i >= 0 && i >= stream_sent[src].size() - 32; i--) begin
      if (covers(stream_sent[src][i], path, cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The messages that may take the path: the two busy streams and the
  // requests of the domain
  function bit path_busy(int busy[2], string path, longint cycle);
    foreach (busy[i]) if (busy_at(busy[i], path, cycle)) return 1'b1;
    return busy_at(-1, path, cycle);
  endfunction

  function bit own_busy(int own, longint cycle);
    return busy_at(own, "", cycle);
  endfunction

  // Cycles from the path's last idle cycle to the rx port's, modulo the
  // period, or -1 when either has none
  function int idle_offset(int own, int busy[2], string path);
    longint last = env.cycle - 2;
    longint path_idle = -1;
    longint own_idle = -1;
    for (longint c = last; c > last - 3 * AGED_PERIOD; c--) begin
      if (path_idle < 0 && !path_busy(busy, path, c)) path_idle = c;
      if (own_idle < 0 && !own_busy(own, c)) own_idle = c;
    end
    if (path_idle < 0 || own_idle < 0) return -1;
    return int'((own_idle - path_idle + 2 * AGED_PERIOD) % AGED_PERIOD);
  endfunction

  // Cycle by cycle from first to last: P the path alone is busy, A the rx
  // port alone, B both, . neither
  function string timeline(int own, int busy[2], string path, longint first, longint last);
    string line = "";
    for (longint c = first; c <= last; c++) begin
      bit on_path = path_busy(busy, path, c);
      bit on_own = own_busy(own, c);
      line = {line, on_path ? (on_own ? "B" : "P") : (on_own ? "A" : ".")};
    end
    return line;
  endfunction

  // The first stage's bound on an aged pinned head (interface specification,
  // Where requests meet). Port 0's ordered requests to the last port are
  // pinned to one middle path, because that port's partner holds back its
  // request credits and the domain's first request stays in the switch.
  // Ports 1 and 2 keep the path busy with five-flit data domains pinned to
  // it, and port 0 streams five-flit data to another port over the other
  // paths. Each round moves port 0's idle cycle to a new place against the
  // path's and sends one more request of the domain, which must be granted
  // onto its path within the bound of the first cycle in which it is older
  // than AGE_LIMIT.
  task test_fab_aged_wait();
    int     own = 0;
    int     busy[2] = '{1, 2};
    int     busy_dst[2] = '{3, 4};
    int     target = cfg.num_ports - 1;
    int     other = cfg.num_ports - 2;
    int     domain = 1;
    int     longest = 0;
    int     longest_round = -1;
    int     late = 0;
    bit     seen;
    bit     pinned;
    string  path;
    csw_msg first;
    if (!fabric_present()) return;

    env.port[target].crd_hold_cls[CLS_REQ] = 1'b1;
    env.port[target].crd_hold_shared = 1'b1;
    // Only the four destinations of the test are routed, which saves the
    // cycles of a whole table
    wait_links_up();
    foreach (busy_dst[i]) apb_write(env.reg_route[busy_dst[i]], route_value(busy_dst[i], 0, 0, 0, 4'b0001));
    apb_write(env.reg_route[target], route_value(target, 0, 0, 0, 4'b0001));
    apb_write(env.reg_route[other], route_value(other, 0, 0, 0, 4'b0001));
    set_sinks(0, 0);
    set_stalls(0, 1);
    apb_write(env.reg_age_limit, AGED_WAIT_LIMIT);

    // The domain's first request stays at the last port and pins the path
    first = ordered_msg(env.random_op(CLS_REQ), target, domain, 0);
    env.port[own].send(first);
    requests.push_back(first);
    wait_first_hop(first, 500, seen);
    if (!seen) begin
      csw_log::error($sformatf("first request tag %0d reached no middle element", first.tag));
      env.port[target].crd_hold_cls[CLS_REQ] = 1'b0;
      env.port[target].crd_hold_shared = 1'b0;
      end_checks();
      return;
    end
    path = csw_fab_paths::first_hop(first.tag);
    csw_log::note($sformatf("port %0d domain %0d to port %0d on path %s", own, domain, target, path));

    // Ports 1 and 2 join the path, then run at full rate
    foreach (busy[i]) begin
      pin_stream(busy[i], busy_dst[i], 2 + i, path, pinned);
      if (!pinned) csw_log::error($sformatf("port %0d never reached the path %s", busy[i], path));
    end
    foreach (busy[i]) stream_gap[busy[i]] = 0;
    stream_dst[own] = other;
    stream_domain[own] = -1;
    stream_gap[own] = AGED_PERIOD;
    stream_on[own] = 1'b1;
    stream_cycles(100);
    if (first.grp != null && first.grp.done) begin
      csw_log::error($sformatf("first request tag %0d left on port %0d although its partner holds back request credit",
                               first.tag, first.grp.deliver_port));
    end

    for (int round = 0; round < AGED_ROUNDS && !env.hung; round++) begin
      csw_msg m;
      longint aged_from;
      longint deadline;
      longint granted;
      int     offset;
      int     wait_after;
      int     on_path = 0;
      int     settle = 0;

      // The requests before it have left the path's buffer, so the path has
      // room for this one whenever it moves no message
      foreach (requests[i]) begin
        while (csw_fab_paths::hops.exists(requests[i].tag) && csw_fab_paths::hops[requests[i].tag].size() < 2 &&
               settle < 500 && !env.hung) begin
          stream_cycles(1);
          settle++;
        end
        if (!csw_fab_paths::hops.exists(requests[i].tag) || csw_fab_paths::hops[requests[i].tag].size() < 2) begin
          csw_log::error($sformatf("round %0d: request tag %0d still in its middle element, so the path may lack room",
                                   round, requests[i].tag));
        end
      end

      // Move port 0's idle cycle to this round's place against the path's
      offset = idle_offset(own, busy, path);
      for (int step = 0; step < 4 && offset >= 0 && offset != round % AGED_PERIOD; step++) begin
        stream_last[own] += (round - offset + AGED_PERIOD) % AGED_PERIOD;
        stream_cycles(4 * AGED_PERIOD);
        offset = idle_offset(own, busy, path);
      end
      if (offset != round % AGED_PERIOD) begin
        csw_log::note($sformatf("round %0d: port %0d's idle cycle %0d cycles after the path's, not %0d (-1: no idle cycle seen)",
                                round, own, offset, round % AGED_PERIOD));
      end

      m = ordered_msg(env.random_op(CLS_REQ), target, domain, 0);
      env.port[own].send(m);
      requests.push_back(m);
      while (m.tail_cycle < 0 && !env.hung) stream_cycles(1);
      aged_from = m.tail_cycle + AGED_FROM_RX;
      deadline = aged_from + AGED_PATH_BOUND + GRANT_TO_MIDDLE;
      while (csw_fab_paths::first_hop(m.tag) == "" && env.cycle <= deadline && !env.hung) stream_cycles(1);

      if (csw_fab_paths::first_hop(m.tag) == "") begin
        int stopped = 0;
        late++;
        csw_log::error($sformatf("round %0d: ordered request tag %0d from port %0d to port %0d, rx cycle %0d, older than AGE_LIMIT by cycle %0d, not granted onto path %s by cycle %0d (bound %0d cycles)",
                                 round, m.tag, own, target, m.tail_cycle, aged_from, path,
                                 deadline - GRANT_TO_MIDDLE, AGED_PATH_BOUND));
        $display("AGED round %0d path and port %0d from cycle %0d: %s", round, own, deadline - 4 * AGED_PERIOD,
                 timeline(own, busy, path, deadline - 4 * AGED_PERIOD, env.cycle - 2));
        // Stop port 0's stream so that the request can go and the rounds
        // go on
        stream_on[own] = 1'b0;
        while (csw_fab_paths::first_hop(m.tag) == "" && stopped < 3000 && !env.hung) begin
          stream_cycles(1);
          stopped++;
        end
        csw_log::note($sformatf("round %0d: port %0d's stream stopped in cycle %0d, request tag %0d %s %0d cycles later",
                                round, own, deadline, m.tag,
                                csw_fab_paths::first_hop(m.tag) == "" ? "still waiting" : "on its path",
                                stopped));
      end
      if (csw_fab_paths::first_hop(m.tag) == "") break;

      granted = csw_fab_paths::first_at[m.tag] - GRANT_TO_MIDDLE;
      wait_after = int'(granted - aged_from);
      if (csw_fab_paths::first_hop(m.tag) != path) begin
        csw_log::error($sformatf("round %0d: request tag %0d took path %s while its domain was pinned to %s",
                                 round, m.tag, csw_fab_paths::first_hop(m.tag), path));
      end
      foreach (busy[i]) begin
        for (int k = 0; k < stream_sent[busy[i]].size(); k++) begin
          int tag = stream_sent[busy[i]][k].tag;
          if (csw_fab_paths::first_hop(tag) == path && csw_fab_paths::first_at[tag] >= m.tail_cycle &&
              csw_fab_paths::first_at[tag] <= granted + GRANT_TO_MIDDLE) on_path++;
        end
      end
      $display("AGED round %0d build %s: port %0d idle %0d cycles after the path; request tag %0d rx cycle %0d, older than the limit by cycle %0d, granted in cycle %0d, %0d cycles %s (bound %0d); %0d messages of ports %0d and %0d took the path meanwhile",
               round, cfg.name, own, offset, m.tag, m.tail_cycle, aged_from, granted,
               wait_after < 0 ? -wait_after : wait_after, wait_after < 0 ? "before" : "after",
               AGED_PATH_BOUND, on_path, busy[0], busy[1]);
      if (longest_round < 0 || wait_after > longest) begin
        longest = wait_after;
        longest_round = round;
      end
      if (!stream_on[own]) begin
        stream_on[own] = 1'b1;
        stream_cycles(10 * AGED_PERIOD);
      end
    end
    $display("AGED build %s: longest wait onto the path after the head was older than AGE_LIMIT %0d cycles (round %0d), %0d of %0d rounds past the bound of %0d",
             cfg.name, longest, longest_round, late, AGED_ROUNDS, AGED_PATH_BOUND);

    // Every stream delivered, then the last port's requests in domain order
    foreach (busy[i]) stop_stream(busy[i]);
    stop_stream(own);
    env.port[target].crd_hold_cls[CLS_REQ] = 1'b0;
    env.port[target].crd_hold_shared = 1'b0;
    end_checks();
  endtask

  // Flood of one egress from every port but the egress and the sender of
  // the aged head: responses from odd ports, one-flit posted writes from
  // even ones, at the full rx rate
  bit flood_on;
  int flood_target;
  int flood_sender;

  function void flood_feed();
    if (!flood_on) return;
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (p == flood_target || p == flood_sender) continue;
      if (env.port[p].queued() >= AGED_CLASS_QUEUE) continue;
      if (p % 2) env.port[p].send(plain_msg(OP_RSP_S, flood_target, 0));
      else env.port[p].send(plain_msg(OP_WR_POSTED, flood_target, 1));
    end
  endfunction

  task flood_cycles(int n);
    repeat (n) begin
      flood_feed();
      wait_cycles(1);
    end
  endtask

  function bit on_tx(csw_msg m);
    return m.grp != null && m.grp.done;
  endfunction

  // An aged snoop, and then an aged request, from the port next to an
  // egress that all other ports flood with aged data and responses must
  // reach its tx within the bound (interface specification, Where
  // requests meet)
  task test_fab_aged_class();
    int ops[2] = '{OP_SNP_INV, OP_RD_CUR};
    int limit;
    int bound;
    int late = 0;
    int longest = -1;

    flood_target = env.rng.below(cfg.num_ports - 1);
    flood_sender = flood_target + 1;
    limit = env.rng.range(AGED_CLASS_LIMIT_MIN, AGED_CLASS_LIMIT_MAX);
    bound = aged_class_bound(cfg.num_ports);
    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    apb_write(env.reg_age_limit, limit);
    csw_log::note($sformatf("egress %0d flooded by every port but %0d, AGE_LIMIT %0d ticks",
                            flood_target, flood_sender, limit));

    foreach (ops[k]) begin
      csw_msg   m;
      opcode_e  op = opcode_e'(ops[k]);
      longint   aged_from;
      longint   deadline;
      longint   watch_end;
      longint   stopped_at = -1;
      int       wait_rx;

      flood_on = 1'b1;
      flood_cycles(AGED_CLASS_START);
      m = plain_msg(ops[k], flood_target, 0);
      env.port[flood_sender].send(m);
      while (m.tail_cycle < 0 && !env.hung) flood_cycles(1);

      // Routed in the next cycle, at its queue head in the one after, and
      // older than the limit one cycle after the tick that takes it past
      aged_from = m.tail_cycle + 2 + (limit + 1) * AGE_TICK + 1;
      deadline = aged_from + bound + AGED_CLASS_TX;
      watch_end = deadline + AGED_CLASS_WATCH * bound;
      while (!on_tx(m) && env.cycle <= watch_end && !env.hung) flood_cycles(1);
      if (!on_tx(m)) begin
        flood_on = 1'b0;
        stopped_at = env.cycle;
        while (!on_tx(m) && env.cycle < stopped_at + 3000 && !env.hung) wait_cycles(1);
      end

      if (!on_tx(m)) begin
        late++;
        csw_log::error($sformatf("%s tag %0d from port %0d, rx cycle %0d, not on tx %0d %0d cycles after the flood stopped in cycle %0d",
                                 op.name(), m.tag, flood_sender, m.tail_cycle,
                                 flood_target, env.cycle - stopped_at, stopped_at));
      end else begin
        wait_rx = int'(m.grp.deliver_cycle - m.tail_cycle);
        if (wait_rx > longest) longest = wait_rx;
        if (m.grp.deliver_cycle > deadline) begin
          late++;
          csw_log::error($sformatf("%s tag %0d from port %0d, rx cycle %0d, older than AGE_LIMIT by cycle %0d, on tx %0d only in cycle %0d%s; due by cycle %0d (bound %0d cycles and %0d to tx)",
                                   op.name(), m.tag, flood_sender, m.tail_cycle,
                                   aged_from, flood_target, m.grp.deliver_cycle,
                                   stopped_at < 0 ? "" : $sformatf(", after the flood stopped in cycle %0d", stopped_at),
                                   deadline, bound, AGED_CLASS_TX));
        end
        $display("AGED CLASS build %s: %s tag %0d from port %0d to port %0d, rx cycle %0d, on tx in cycle %0d, %0d cycles after rx, %s (due by %0d cycles after rx, AGE_LIMIT %0d ticks)",
                 cfg.name, op.name(), m.tag, flood_sender, flood_target, m.tail_cycle,
                 m.grp.deliver_cycle, wait_rx,
                 stopped_at < 0 ? "during the flood" : $sformatf("after the flood stopped in cycle %0d", stopped_at),
                 deadline - m.tail_cycle, limit);
      end

      flood_on = 1'b0;
      drain();
    end
    $display("AGED CLASS build %s: %0d of %0d heads late, longest wait from rx to tx %0d cycles, bound %0d cycles from the aged cycle",
             cfg.name, late, $size(ops), longest, bound);
    end_checks();
  endtask

  // Snoops, responses and data from three ports at the full rx rate, the
  // data one to four payload flits long
  bit hold_on;
  int hold_target;
  int hold_sources[3];
  int hold_ops[3] = '{OP_SNP_INV, OP_RSP_S, OP_WR_POSTED};

  function void hold_feed();
    if (!hold_on) return;
    foreach (hold_sources[i]) begin
      int src = hold_sources[i];
      int len = (i == 2) ? env.rng.range(1, MAX_PAYLOAD_FLITS) : 0;
      if (env.port[src].queued() >= AGED_CLASS_QUEUE) continue;
      env.port[src].send(plain_msg(hold_ops[i], hold_target, len));
    end
  endfunction

  task hold_cycles(int n);
    repeat (n) begin
      hold_feed();
      wait_cycles(1);
    end
  endtask

  // A request for a port whose partner returns one credit every HOLD_GAP
  // cycles while three other ports keep the port busy with snoops,
  // responses and data. Once it is older than AGE_LIMIT it must be on tx
  // within the grant bound of an aged head and then the credit hold's
  // bound for a request (interface specification, Where requests meet and
  // Credit hold).
  task test_fab_hold_request();
    int requester;
    int senders[$];
    int hold_bound = (11 + 4 * cfg.vcs_per_class) * HOLD_GAP + 2 * HOLD_WEIGHT_SUM + 6;
    int bound = aged_class_bound(cfg.num_ports) + hold_bound;
    int late = 0;
    int longest = -1;

    hold_target = cfg.num_ports - 1;
    // The requester and the three sources share a group of eight ports, so
    // that in the multistage fabric they share every element input on
    // their way
    foreach (hold_sources[i]) hold_sources[i] = i + 1;
    requester = 0;
    senders = {hold_sources[0], hold_sources[1], hold_sources[2], requester};
    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    apb_write(env.reg_age_limit, HOLD_AGE_TICKS);

    // The partner keeps its dedicated request credits once they are spent,
    // so that each request needs a general credit, which the other classes
    // take as it comes back
    env.port[hold_target].crd_hold_cls[CLS_REQ] = 1'b1;
    for (int v = 0; v < cfg.vcs_per_class; v++) begin
      env.port[requester].send(plain_msg(OP_RD_CUR, hold_target, 0));
    end
    wait_sources_done(senders, 2000, "requests on the dedicated credits");

    for (int round = 0; round < HOLD_ROUNDS && !env.hung; round++) begin
      csw_msg m;
      longint aged_from;
      longint deadline;
      longint stopped_at = -1;
      int     wait_rx;

      env.port[hold_target].crd_gap = HOLD_GAP;
      hold_on = 1'b1;
      hold_cycles(HOLD_SETTLE);
      m = plain_msg(OP_RD_CUR, hold_target, 0);
      env.port[requester].send(m);
      while (m.tail_cycle < 0 && !env.hung) hold_cycles(1);

      // Older than the limit as in the aged-class test, then granted, then
      // held for credit
      aged_from = m.tail_cycle + 2 + (HOLD_AGE_TICKS + 1) * AGE_TICK + 1;
      deadline = aged_from + bound + AGED_CLASS_TX;
      while (!on_tx(m) && env.cycle <= deadline + AGED_CLASS_WATCH * bound && !env.hung) begin
        hold_cycles(1);
      end
      if (!on_tx(m)) begin
        hold_on = 1'b0;
        env.port[hold_target].crd_gap = 0;
        stopped_at = env.cycle;
        while (!on_tx(m) && env.cycle < stopped_at + 3000 && !env.hung) wait_cycles(1);
      end

      if (!on_tx(m)) begin
        late++;
        csw_log::error($sformatf("round %0d: request tag %0d from port %0d, rx cycle %0d, not on tx %0d %0d cycles after the traffic stopped and credit came back at once in cycle %0d",
                                 round, m.tag, requester, m.tail_cycle, hold_target,
                                 env.cycle - stopped_at, stopped_at));
      end else begin
        wait_rx = int'(m.grp.deliver_cycle - m.tail_cycle);
        if (wait_rx > longest) longest = wait_rx;
        if (m.grp.deliver_cycle > deadline) begin
          late++;
          csw_log::error($sformatf("round %0d: request tag %0d from port %0d, rx cycle %0d, older than AGE_LIMIT by cycle %0d, on tx %0d only in cycle %0d%s; due by cycle %0d (%0d cycles for the grant, %0d for the credit hold and %0d to tx)",
                                   round, m.tag, requester, m.tail_cycle, aged_from, hold_target,
                                   m.grp.deliver_cycle,
                                   stopped_at < 0 ? "" : $sformatf(", after the traffic stopped in cycle %0d", stopped_at),
                                   deadline, aged_class_bound(cfg.num_ports), hold_bound,
                                   AGED_CLASS_TX));
        end
        $display("HOLD round %0d build %s: request tag %0d from port %0d to port %0d, rx cycle %0d, on tx in cycle %0d, %0d cycles after rx, %s (due by %0d cycles after rx)",
                 round, cfg.name, m.tag, requester, hold_target, m.tail_cycle,
                 m.grp.deliver_cycle, wait_rx,
                 stopped_at < 0 ? "with the slow partner" : $sformatf("after the traffic stopped in cycle %0d", stopped_at),
                 deadline - m.tail_cycle);
      end

      hold_on = 1'b0;
      env.port[hold_target].crd_gap = 0;
      wait_sources_done(senders, 20000, $sformatf("round %0d", round));
    end
    env.port[hold_target].crd_hold_cls[CLS_REQ] = 1'b0;
    $display("HOLD build %s: %0d of %0d requests late, longest wait from rx to tx %0d cycles, bound %0d cycles from the aged cycle",
             cfg.name, late, HOLD_ROUNDS, longest, bound + AGED_CLASS_TX);
    end_checks();
  endtask

  task run_test(string name);
    case (name)
      "fab_aged_wait": test_fab_aged_wait();
      "fab_aged_class": test_fab_aged_class();
      "fab_hold_request": test_fab_hold_request();
      default:         super.run_test(name);
    endcase
  endtask
endclass
