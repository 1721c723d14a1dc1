// Class weights in random settings, included in the csw_tests class

  // Each setting draws an egress, a destination ID routed to it alone, one
  // to three rx ports per class and a weight per class. Every sink takes
  // its flits and returns the credit at once, and each class's share of
  // the egress's tx flits must be within the tolerance of its weight over
  // the sum of the four weights (interface specification, Egress
  // arbitration).
  localparam int RANDW_SETTINGS = 8;
  // The window must open at least 300 cycles after the classes began
  // waiting for the egress, which is a few cycles after their first
  // messages are offered on rx, so we count from the first offer and wait
  // 350
  localparam int RANDW_SETTLE = 350;
  localparam int RANDW_WINDOW = 2000;
  localparam int RANDW_MAX_PORTS = 3;
  localparam int RANDW_QUEUE = 8;
  localparam int RANDW_MAX_WEIGHT = 8;
  localparam real RANDW_TOLERANCE = 2.0;

  int randw_ops[NUM_CLASSES][$];
  int randw_ports[NUM_CLASSES][$];
  int randw_egress;
  int randw_node;

  // Unordered unicast opcodes. In a build with a filter the caching reads
  // and CMP are left out, because their slice holds them before they queue
  // for the egress.
  function void randw_pick_ops();
    foreach (randw_ops[c]) randw_ops[c].delete();
    randw_ops[CLS_REQ] = '{OP_RD_CUR, OP_CLEAN_EVICT};
    if (!cfg.filter_present) begin
      randw_ops[CLS_REQ].push_back(OP_RD_SHARED);
      randw_ops[CLS_REQ].push_back(OP_RD_OWN);
    end
    randw_ops[CLS_SNP] = '{OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR, OP_BI_SNP};
    randw_ops[CLS_RSP] = '{OP_RSP_I, OP_RSP_S, OP_RSP_FLT, OP_BI_RSP, OP_RSP_ERR, OP_CMP_ERR};
    if (!cfg.filter_present) randw_ops[CLS_RSP].push_back(OP_CMP);
    randw_ops[CLS_DAT] = '{OP_RSP_I_DATA, OP_RSP_S_DATA, OP_CMP_DATA, OP_WRITE_BACK,
                           OP_WR_POSTED, OP_DATA_ERR};
  endfunction

  function csw_msg randw_msg(int cls);
    int     op = randw_ops[cls][env.rng.below(randw_ops[cls].size())];
    int     len = (cls == CLS_DAT) ? env.rng.range(1, MAX_PAYLOAD_FLITS) : 0;
    csw_msg m = plain_msg(op, randw_node, len);
    m.hdr.mcast = 1'b0;
    env.rebuild(m);
    return m;
  endfunction

  // Keep every rx port of a class busy
  function void randw_feed();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < randw_ports[c].size(); i++) begin
        int p = randw_ports[c][i];
        while (env.port[p].queued() < RANDW_QUEUE) env.port[p].send(randw_msg(c));
      end
    end
  endfunction

  // Egress, rx ports and route of one setting, drawn with the test's own
  // generator so that a seed gives the same settings in every simulator
  function void randw_draw();
    int free[$];
    int order[NUM_CLASSES];
    int slot;
    int cand[4];

    randw_egress = env.rng.below(cfg.num_ports);
    randw_node = env.rng.below(NODE_SWITCH);
    for (int p = 0; p < cfg.num_ports; p++) if (p != randw_egress) free.push_back(p);
    for (int i = free.size() - 1; i > 0; i--) begin
      int j = env.rng.below(i + 1);
      int t = free[i];
      free[i] = free[j];
      free[j] = t;
    end

    // Classes take their ports in random order, so that in a small build
    // no class is short of ports more often than another
    for (int c = 0; c < NUM_CLASSES; c++) order[c] = c;
    for (int i = NUM_CLASSES - 1; i > 0; i--) begin
      int j = env.rng.below(i + 1);
      int t = order[i];
      order[i] = order[j];
      order[j] = t;
    end
    foreach (randw_ports[c]) randw_ports[c].delete();
    for (int k = 0; k < NUM_CLASSES; k++) begin
      int most = free.size() - (NUM_CLASSES - 1 - k);
      int count = env.rng.range(1, (most < RANDW_MAX_PORTS) ? most : RANDW_MAX_PORTS);
      repeat (count) randw_ports[order[k]].push_back(free.pop_front());
    end

    // The egress in one random slot, the other slots not valid
    slot = env.rng.below(4);
    for (int k = 0; k < 4; k++) cand[k] = (k == slot) ? randw_egress : env.rng.below(cfg.num_ports);
    route_plan[randw_node] = route_value(cand[0], cand[1], cand[2], cand[3], 1 << slot);
  endfunction

  function string randw_port_list(int cls);
    string text = "";
    for (int i = 0; i < randw_ports[cls].size(); i++) begin
      text = {text, (i == 0) ? "" : " ", $sformatf("%0d", randw_ports[cls][i])};
    end
    return text;
  endfunction

  task test_class_weights_random();
    int  misses = 0;
    real worst = 0.0;

    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    randw_pick_ops();

    for (int s = 0; s < RANDW_SETTINGS; s++) begin
      logic [31:0] weights = '0;
      int          weight[NUM_CLASSES];
      int          sum = 0;
      longint      window_from[NUM_CLASSES];
      longint      count[NUM_CLASSES];
      longint      total = 0;
      longint      start;
      string       line;
      bit          missed = 1'b0;

      // New setting on an idle switch
      randw_draw();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        weights[8*c+:8] = 8'(env.rng.range(0, RANDW_MAX_WEIGHT));
        weight[c] = (weights[8*c+:8] == 0) ? 1 : int'(weights[8*c+:8]);
        sum += weight[c];
      end
      apb_write(env.reg_class_weight, weights);
      apb_write(env.reg_route[randw_node], route_plan[randw_node]);

      // Traffic of every class from here on
      start = env.cycle;
      repeat (RANDW_SETTLE) begin
        randw_feed();
        wait_cycles(1);
      end
      for (int c = 0; c < NUM_CLASSES; c++) window_from[c] = env.port[randw_egress].rcvd_cls_flits[c];
      repeat (RANDW_WINDOW) begin
        randw_feed();
        wait_cycles(1);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        count[c] = env.port[randw_egress].rcvd_cls_flits[c] - window_from[c];
        total += count[c];
      end

      line = $sformatf("RANDW build %s setting %0d: egress %0d ID %0d CLASS_WEIGHT %08h, %0d flits in cycles %0d to %0d;",
                       cfg.name, s, randw_egress, randw_node, weights, total,
                       start + RANDW_SETTLE, start + RANDW_SETTLE + RANDW_WINDOW);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        real share = (total == 0) ? 0.0 : 100.0 * real'(count[c]) / real'(total);
        real want = 100.0 * real'(weight[c]) / real'(sum);
        real off = (share > want) ? share - want : want - share;
        line = {line, $sformatf(" class %0d ports [%s] weight %0d share %0.1f%% target %0.1f%%;", c,
                                randw_port_list(c), weight[c], share, want)};
        if (off > worst) worst = off;
        if (off > RANDW_TOLERANCE) begin
          missed = 1'b1;
          csw_log::error($sformatf("setting %0d, CLASS_WEIGHT %08h: class %0d from ports [%s] took %0.1f%% of the %0d flits on tx %0d in cycles %0d to %0d, expected %0.1f%% within %0.1f points",
                                   s, weights, c, randw_port_list(c), share, total, randw_egress,
                                   start + RANDW_SETTLE, start + RANDW_SETTLE + RANDW_WINDOW,
                                   want, RANDW_TOLERANCE));
        end
      end
      $display("%s%s", line, missed ? " MISS" : " within tolerance");
      if (missed) misses++;

      // Drain before the next setting's writes
      drain();
    end
    $display("RANDW build %s: %0d of %0d settings missed, largest distance from the weighted share %0.1f points, tolerance %0.1f",
             cfg.name, misses, RANDW_SETTINGS, worst, RANDW_TOLERANCE);
    end_checks();
  endtask
