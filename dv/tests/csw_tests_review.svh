// Ordered domain paths at the first stage's grant register, and the stall discard slot

// Messages of each burst of the path test, and the bursts of each phase
localparam int PATH_BURST = 12;
localparam int PATH_BURSTS = 40;

// Domains of each class that the path test keeps in one queue. Fewer than
// four, so that no message waits for a tracker entry.
localparam int PATH_DOMAINS = 3;

// Cycles between two writes of FENCE in the fenced phases
localparam int PATH_FENCE_GAP = 150;

// Cycles of the stalled phase of the bypass test, and the chance in percent
// per cycle of a response for the stalled port. The stalled ports share one
// discard slot in 8 cycles, so responses come slower than one in 16 cycles
// and the port's response queue is often empty.
localparam int BYPASS_CYCLES = 30000;
localparam int BYPASS_RSP_PCT = 3;

class csw_tests_review extends csw_tests_border;

  // Ordered messages of the path test, per (class, domain), in rx order,
  // and every message of its bursts, per class
  csw_msg path_runs[string][$];
  csw_msg path_all[NUM_CLASSES][$];

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  // A burst into one (class, egress) queue of src: domains take turns, with
  // an unordered message of the class now and then, so that a queue's head
  // and second belong to one domain in some cycles and to two in others
  function void path_burst(int src, int node, int cls);
    for (int i = 0; i < PATH_BURST; i++) begin
      csw_msg m;
      int     op = env.random_op(cls);
      int     len = (cls == CLS_DAT) ? env.rng.range(1, MAX_PAYLOAD_FLITS) : 0;
      if (env.rng.chance(20)) begin
        m = plain_msg(op, node, len);
        m.vc = 0;
      end else begin
        int domain = (env.rng.chance(70) ? i : env.rng.below(PATH_DOMAINS)) % PATH_DOMAINS;
        domain = domain * cfg.vcs_per_class;
        m = ordered_msg(op, node, domain, len);
        path_runs[$sformatf("%0d.%0d", cls, domain)].push_back(m);
      end
      path_all[cls].push_back(m);
      env.port[src].send(m);
    end
  endfunction

  // One phase: bursts of requests and posted writes from src to node, over
  // background traffic between all ports, with middle elements fenced in
  // turn when fenced is set
  task path_phase(int src, int node, bit fenced);
    int     middles = cfg.num_ports / 8;
    int     turn = 0;
    longint next_fence = env.cycle + PATH_FENCE_GAP;
    for (int b = 0; b < PATH_BURSTS && !env.hung; b++) begin
      path_burst(src, node, (b % 2 == 0) ? CLS_REQ : CLS_DAT);
      while (env.port[src].queued() > PATH_BURST / 2 && !env.hung) begin
        wait_cycles(1);
        if (fenced && env.cycle >= next_fence) begin
          // Every third write clears the fence, the others fence one middle
          logic [31:0] value = (turn % 3 == 2) ? '0 : 32'h1 << (turn % middles);
          void'(env.apb.push(1'b1, reg_fence, value));
          turn++;
          next_fence = env.cycle + PATH_FENCE_GAP;
        end
      end
    end
    if (fenced) void'(env.apb.push(1'b1, reg_fence, '0));
  endtask

  // Three messages of one queue that entered their middle elements in
  // consecutive cycles were granted in consecutive cycles, the second and
  // third each in place of the head granted before. Where the first and
  // third share a domain and the second does not, the third's pin came
  // from an offer register written in the cycle the first one's grant
  // reached the ingress.
  function int count_pin_in_write(int cls);
    int count = 0;
    for (int i = 2; i < path_all[cls].size(); i++) begin
      csw_msg a = path_all[cls][i-2];
      csw_msg b = path_all[cls][i-1];
      csw_msg c = path_all[cls][i];
      if (!csw_fab_paths::first_at.exists(a.tag) || !csw_fab_paths::first_at.exists(b.tag) ||
          !csw_fab_paths::first_at.exists(c.tag)) continue;
      if (!a.hdr.ordered || !c.hdr.ordered || a.hdr.domain != c.hdr.domain) continue;
      if (b.hdr.ordered && b.hdr.domain == a.hdr.domain) continue;
      if (csw_fab_paths::first_at[b.tag] == csw_fab_paths::first_at[a.tag] + 1 &&
          csw_fab_paths::first_at[c.tag] == csw_fab_paths::first_at[b.tag] + 1) begin
        count++;
      end
    end
    return count;
  endfunction

  // Each message of a domain against the one before it: a message that
  // entered its middle element while the one before had not yet left on tx
  // was granted while that one was in flight, so it must have kept its
  // path. One that entered a cycle after the one before was granted in the
  // cycle after it, in place of the queue's head.
  function void check_paths(ref int kept, ref int moved, ref int behind);
    foreach (path_runs[key]) begin
      csw_msg run[$] = path_runs[key];
      for (int i = 1; i < run.size(); i++) begin
        csw_msg prev = run[i-1];
        csw_msg next = run[i];
        string  prev_path = csw_fab_paths::first_hop(prev.tag);
        string  next_path = csw_fab_paths::first_hop(next.tag);
        longint entered;
        if (prev.grp == null || !prev.grp.done || next.grp == null || !next.grp.done ||
            prev_path == "" || next_path == "") begin
          csw_log::error($sformatf("domain %s: tag %0d or %0d not delivered through the fabric",
                                   key, prev.tag, next.tag));
          continue;
        end
        entered = csw_fab_paths::first_at[next.tag];
        if (entered <= prev.grp.deliver_cycle) begin
          kept++;
          if (entered == csw_fab_paths::first_at[prev.tag] + 1) behind++;
          if (next_path != prev_path) begin
            csw_log::error($sformatf("domain %s: tag %0d entered %s in cycle %0d while tag %0d, which took %s, left tx only in cycle %0d",
                                     key, next.tag, next_path, entered, prev.tag, prev_path,
                                     prev.grp.deliver_cycle));
          end
        end else if (next_path != prev_path) begin
          moved++;
        end
      end
    end
  endfunction

  // The messages of an ordered domain keep the middle path of the domain
  // while an earlier one has been granted and has not left (interface
  // specification, Ordering domains). One rx port keeps queues of requests
  // and posted writes in three domains each, mixed with unordered messages,
  // so that the first stage's grant register meets a second of the head's
  // own domain, a second of another domain whose pin comes with the grant
  // arriving in that cycle, and pins that end between two messages. The
  // phases run with a fast sink, a slow one, short head ages and fences.
  task test_review_domain_paths();
    int src;
    int node;
    int kept = 0;
    int moved = 0;
    int behind = 0;
    int between = 0;
    if (cfg.fabric == 0) begin
      csw_log::error("review_domain_paths needs the multistage fabric");
      return;
    end
    start_switch();
    set_sinks(0, 0);
    src = env.rng.below(8);
    node = 8 + env.rng.below(cfg.num_ports - 8);
    csw_log::note($sformatf("domain paths from port %0d to port %0d", src, node));

    env.gen_dst_ids.delete();
    for (int p = 0; p < cfg.num_ports; p++) env.gen_dst_ids.push_back(p);
    env.gen_rate = 12;
    env.gen_max_queue = 4;
    env.gen_ordered_pct = 0;
    env.gen_on = 1'b1;

    path_phase(src, node, 1'b0);
    env.port[node].sink_lat_min = 10;
    env.port[node].sink_lat_max = 40;
    path_phase(src, node, 1'b0);
    apb_write(env.reg_age_limit, 32'h1);
    path_phase(src, node, 1'b1);
    env.port[node].sink_lat_min = 0;
    env.port[node].sink_lat_max = 0;
    path_phase(src, node, 1'b1);
    apb_write(env.reg_age_limit, 32'h10);

    end_checks();
    check_paths(kept, moved, behind);
    between = count_pin_in_write(CLS_REQ) + count_pin_in_write(CLS_DAT);
    $display("REVIEW domain paths build %s: %0d messages granted behind one in flight kept its path (%0d of them in the cycle after it, %0d two cycles after it with another domain's grant between), %0d moved after their domain drained",
             cfg.name, kept, behind, between, moved);
    if (kept == 0) csw_log::error("no message was granted while the one before it was in flight");
    if (moved == 0) csw_log::error("no domain took a new path after it drained");
    if (behind == 0) csw_log::error("no message of a domain was granted in the cycle after the one before it");
  endtask

  // Waits until bit port of CRD_STALLED reads set, and logs the stall of
  // its class with the model
  task wait_stalled(int port, int cls, int limit);
    logic [31:0] value;
    int          waited = 0;
    do begin
      apb_read(env.reg_crd_stalled, value);
      waited += 4;
    end while (!value[port] && waited < limit && !env.hung);
    if (!value[port]) begin
      csw_log::error($sformatf("CRD_STALLED bit %0d not set after %0d cycles", port, waited));
    end else begin
      env.model.log_stall(port, cls, env.cycle);
    end
  endtask

  // A stalled class presents nothing on tx (interface specification, Credit
  // stall), also in a discard slot in which the stalled classes of the port
  // cannot win. Port x stalls in the response class and port y in the
  // request class. The partner of x sends CLEAN_EVICT to y, so each discard
  // at y makes a CMP_ERR for x, which x drops at the head of its queue of
  // stall responses, while single responses for x arrive from the fabric
  // one at a time, some of them in a slot of x. The test counts response
  // flits on tx of x after its stall, and the port model checks the credit
  // of every tx flit.
  task test_review_stall_bypass();
    int          x = 5;
    int          y = 6;
    longint      rsp_before;
    longint      start;
    int          sent = 0;
    logic [31:0] events;
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    start_switch();
    set_sinks(2, 2);
    apb_write(env.reg_crd_timeout, 2);
    apb_write(env.reg_err_cap_info, 32'h8000_0000);

    for (int d = 0; d < cfg.num_ports; d++) if (d != x && d != y) env.gen_dst_ids.push_back(d);
    env.gen_rate = 10;
    env.gen_max_queue = 4;
    env.gen_ordered_pct = 0;
    env.gen_poison_pct = 0;
    env.gen_on = 1'b1;

    env.model.arm_stall(x, NUM_CLASSES'(1) << CLS_RSP);
    env.model.arm_stall(y, NUM_CLASSES'(1) << CLS_REQ);
    env.port[x].sink_hold[CLS_RSP] = 1'b1;
    env.port[y].sink_hold[CLS_REQ] = 1'b1;

    // Use up the credit of both classes, so both timers fire
    for (int i = 0; i < cfg.prot_credits + cfg.gen_credits + 2 * cfg.vcs_per_class; i++) begin
      int from = env.rng.below(cfg.num_ports);
      if (from == x || from == y) from = (x + 2 + i % 4) % cfg.num_ports;
      env.port[from].send(plain_msg(OP_RSP_I, x));
    end
    for (int i = 0; i < cfg.gen_credits + 2 * cfg.vcs_per_class; i++) begin
      env.port[x].send(plain_msg(OP_CLEAN_EVICT, y));
    end
    wait_stalled(x, CLS_RSP, 4000);
    wait_stalled(y, CLS_REQ, 4000);
    rsp_before = env.port[x].rcvd_cls_flits[CLS_RSP];

    // Evictions from x to y and single responses for x
    start = env.cycle;
    while (env.cycle < start + BYPASS_CYCLES && !env.hung) begin
      if (env.port[x].queued() < 2) env.port[x].send(plain_msg(OP_CLEAN_EVICT, y));
      if (env.rng.chance(BYPASS_RSP_PCT)) begin
        int from = env.rng.below(cfg.num_ports);
        if (from != x && from != y && env.port[from].queued() < 4) begin
          env.port[from].send(plain_msg(env.rng.range(OP_RSP_I, OP_RSP_S), x));
          sent++;
        end
      end
      wait_cycles(1);
    end
    if (env.port[x].rcvd_cls_flits[CLS_RSP] != rsp_before) begin
      csw_log::error($sformatf("port %0d sent %0d response flits on tx while its response class was stalled",
                               x, env.port[x].rcvd_cls_flits[CLS_RSP] - rsp_before));
    end
    apb_read(env.reg_err_count[CRD_STALL_ERR], events);
    $display("REVIEW stall bypass build %s: %0d responses for port %0d over %0d cycles of its stall, %0d response flits on its tx, ERR_COUNT[9] %0d",
             cfg.name, sent, x, BYPASS_CYCLES, env.port[x].rcvd_cls_flits[CLS_RSP] - rsp_before,
             events[15:0]);
    if (events[15:0] < BYPASS_CYCLES / 64) begin
      csw_log::error($sformatf("ERR_COUNT[9] %0d after %0d cycles of both stalls, expected a discard at port %0d in most of its slots",
                               events[15:0], BYPASS_CYCLES, y));
    end

    // Both partners take everything again and retrain their links
    env.gen_on = 1'b0;
    env.port[x].sink_hold[CLS_RSP] = 1'b0;
    env.port[y].sink_hold[CLS_REQ] = 1'b0;
    env.port[x].partner_down_left = 12;
    env.port[y].partner_down_left = 12;
    wait_cycles(3);
    env.model.disarm_stall(x);
    env.model.disarm_stall(y);
    wait_cycles(40);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, "CRD_STALLED after the links retrained");
    end_checks();
  endtask

  task run_test(string name);
    case (name)
      "review_domain_paths": test_review_domain_paths();
      "review_stall_bypass": test_review_stall_bypass();
      default:               super.run_test(name);
    endcase
  endtask
endclass
