// Class weights near the top of their range, included in the csw_tests class

  // One rx port a class keeps messages waiting for one egress at the full rx
  // rate, and every partner returns each credit at once. The shares are
  // counted over at least 2,000 cycles and at least 100 times the largest
  // weight, from at least 300 cycles after the classes began waiting, with
  // AGE_LIMIT at its reset value (interface specification, Egress
  // arbitration). The egress's tx flits are sampled every LARGEW_STEP
  // cycles over a span of one window and LARGEW_SLIDE cycles more, and
  // every window in the span must give each class its weight over the sum
  // within the tolerance.
  localparam int LARGEW_SETTLE = 300;
  localparam int LARGEW_MIN_WINDOW = 2000;
  localparam int LARGEW_WINDOW_PER_WEIGHT = 100;
  localparam int LARGEW_SLIDE = 1000;
  localparam int LARGEW_STEP = 50;
  localparam int LARGEW_AGE_LIMIT_RESET = 32'h10;
  localparam real LARGEW_TOLERANCE = 2.0;

  // Every source presents a header on rx well within this many cycles
  localparam int LARGEW_START_LIMIT = 200;

  localparam int AGEDW_ID = 40;
  localparam int AGEDW_QUEUE = 8;

  string largew_class_names[NUM_CLASSES] = '{"request", "snoop", "response", "data"};
  logic [31:0] largew_values[2] = '{32'h01ff_ffff, 32'hffff_ffff};
  // Request, snoop, response and data weights from the low byte up
  logic [31:0] agedw_values[5] = '{32'h01ff_ffff, 32'hc9b0_9e08, 32'ha6de_0bb6, 32'h01a0_a0a0,
                                   32'h0391_8255};
  // A setting of three weights at 255 goes before each later 0x010101FF
  logic [31:0] agedw_low_values[5] = '{32'h0101_01ff, 32'h01ff_ffff, 32'h0101_01ff, 32'h01ff_ffff,
                                       32'h0101_01ff};
  int          agedw_low_lengths[5] = '{1, 1, 1, MAX_PAYLOAD_FLITS, MAX_PAYLOAD_FLITS};
  int          largew_ports[NUM_CLASSES];
  int          largew_data_len = 1;

  // Keep every source's rx busy: single flits, and data of largew_data_len
  // payload flits
  function void largew_feed();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int i = 0; i < weight_sources[c].size(); i++) begin
        int src = weight_sources[c][i];
        if (env.port[src].queued() >= weight_queue) continue;
        env.port[src].send(plain_msg(weight_ops[c], weight_dst_id, (c == CLS_DAT) ? largew_data_len : 0));
      end
    end
  endfunction

  task largew_cycles(int n);
    repeat (n) begin
      largew_feed();
      wait_cycles(1);
    end
  endtask

  function longint largew_rx(int cls);
    return env.model.rx_flits[largew_ports[cls]];
  endfunction

  task largew_check_age_limit();
    logic [31:0] value;
    apb_read(env.reg_age_limit, value);
    if (value[7:0] != 8'(LARGEW_AGE_LIMIT_RESET)) begin
      csw_log::error($sformatf("AGE_LIMIT reads %02h, not its reset value %02h", value[7:0],
                               LARGEW_AGE_LIMIT_RESET));
    end
  endtask

  // One setting: the sources of largew_ports start from an idle switch with
  // the weights given, the shares are counted and checked, then the sources
  // stop and the switch drains. Returns the largest distance from a
  // weighted share in any window.
  task largew_case(string tag, logic [31:0] value, output real worst);
    int     weight[NUM_CLASSES];
    int     sum = 0;
    int     largest = 0;
    int     window;
    int     span;
    int     samples;
    int     window_steps;
    longint rx_base[NUM_CLASSES];
    longint sample[][NUM_CLASSES];
    longint began;
    longint span_total = 0;
    bit     waiting;
    real    want[NUM_CLASSES];
    real    class_worst[NUM_CLASSES];
    int     class_from[NUM_CLASSES];
    real    class_share[NUM_CLASSES];
    int     worst_from = 0;
    real    worst_share[NUM_CLASSES];
    string  line;

    worst = 0.0;

    // A weight of 0 counts as 1
    for (int c = 0; c < NUM_CLASSES; c++) begin
      weight[c] = int'(value[8*c+:8]);
      if (weight[c] == 0) weight[c] = 1;
      sum += weight[c];
      if (weight[c] > largest) largest = weight[c];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      want[c] = 100.0 * real'(weight[c]) / real'(sum);
      class_worst[c] = -1.0;
    end
    window = LARGEW_WINDOW_PER_WEIGHT * largest;
    if (window < LARGEW_MIN_WINDOW) window = LARGEW_MIN_WINDOW;
    span = window + LARGEW_SLIDE;
    samples = span / LARGEW_STEP + 1;
    window_steps = window / LARGEW_STEP;

    // Sources start on the idle switch
    apb_write(env.reg_class_weight, value);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rx_base[c] = largew_rx(c);
      weight_sources[c].delete();
      weight_sources[c].push_back(largew_ports[c]);
    end

    // The classes began waiting once each has a flit in the switch
    began = env.cycle;
    do begin
      largew_cycles(1);
      waiting = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) if (largew_rx(c) == rx_base[c]) waiting = 1'b0;
    end while (!waiting && env.cycle < began + LARGEW_START_LIMIT && !env.hung);
    if (!waiting) begin
      csw_log::error($sformatf("%s CLASS_WEIGHT %08h: a class had no flit on rx %0d cycles after its source started",
                               tag, value, LARGEW_START_LIMIT));
      worst = 100.0;
      for (int c = 0; c < NUM_CLASSES; c++) weight_sources[c].delete();
      drain();
      return;
    end
    began = env.cycle;

    largew_cycles(LARGEW_SETTLE);
    sample = new[samples];
    for (int k = 0; k < samples; k++) begin
      if (k != 0) largew_cycles(LARGEW_STEP);
      for (int c = 0; c < NUM_CLASSES; c++) sample[k][c] = env.port[weight_target].rcvd_cls_flits[c];
    end
    for (int c = 0; c < NUM_CLASSES; c++) weight_sources[c].delete();
    if (env.hung) begin
      csw_log::error($sformatf("%s CLASS_WEIGHT %08h: the switch hung before the span ended", tag, value));
      worst = 100.0;
      return;
    end

    // Every window of the span
    for (int k = 0; k + window_steps < samples; k++) begin
      int     last = k + window_steps;
      longint total = 0;
      real    share[NUM_CLASSES];
      real    window_worst = 0.0;
      for (int c = 0; c < NUM_CLASSES; c++) total += sample[last][c] - sample[k][c];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        real off;
        share[c] = (total == 0) ? 0.0 : 100.0 * real'(sample[last][c] - sample[k][c]) / real'(total);
        off = (share[c] > want[c]) ? share[c] - want[c] : want[c] - share[c];
        if (off > class_worst[c]) begin
          class_worst[c] = off;
          class_from[c] = LARGEW_SETTLE + k * LARGEW_STEP;
          class_share[c] = share[c];
        end
        if (off > window_worst) window_worst = off;
      end
      if (window_worst > worst || k == 0) begin
        worst = window_worst;
        worst_from = LARGEW_SETTLE + k * LARGEW_STEP;
        worst_share = share;
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (class_worst[c] > LARGEW_TOLERANCE) begin
        csw_log::error($sformatf("%s CLASS_WEIGHT %08h, data of %0d payload flits: %s took %0.1f%% of tx %0d in the %0d cycles from cycle %0d after the classes began waiting, expected %0.1f%% within %0.1f points",
                                 tag, value, largew_data_len, largew_class_names[c], class_share[c],
                                 weight_target, window, class_from[c], want[c], LARGEW_TOLERANCE));
      end
    end

    // Shares over the span and in the worst window
    for (int c = 0; c < NUM_CLASSES; c++) span_total += sample[samples-1][c] - sample[0][c];
    line = $sformatf("%s build %s CLASS_WEIGHT %08h, data of %0d payload flits, %0d flits on tx %0d in the %0d cycles from cycle %0d after the classes began waiting:",
                     tag, cfg.name, value, largew_data_len, span_total, weight_target, span,
                     LARGEW_SETTLE);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real share = (span_total == 0) ? 0.0 :
                   100.0 * real'(sample[samples-1][c] - sample[0][c]) / real'(span_total);
      line = {line, $sformatf(" %s %0.1f%% (target %0.2f%%)", largew_class_names[c], share, want[c])};
    end
    line = {line, $sformatf("; worst window of %0d cycles from cycle %0d, %0.1f points off:", window,
                            worst_from, worst)};
    for (int c = 0; c < NUM_CLASSES; c++) begin
      line = {line, $sformatf(" %s %0.1f%%", largew_class_names[c], worst_share[c])};
    end
    $display("%s", line);

    drain();
  endtask

  // The settings in turn, each with data of the given payload flits, and
  // the largest distance of any of them
  task largew_settings(string tag, logic [31:0] values[], int lengths[]);
    real   worst = 0.0;
    string worst_case = "none";

    foreach (values[s]) begin
      real off;
      if (env.hung) break;
      largew_data_len = lengths[s];
      largew_case(tag, values[s], off);
      if (off > worst) begin
        worst = off;
        worst_case = $sformatf("CLASS_WEIGHT %08h, data of %0d payload flits", values[s],
                               largew_data_len);
      end
    end
    largew_data_len = 1;
    $display("%s build %s: largest distance from the weighted share %0.1f points (%s), tolerance %0.1f",
             tag, cfg.name, worst, worst_case, LARGEW_TOLERANCE);
    end_checks();
  endtask

  // Ports 0, N/4, N/2 and 3N/4 send the last port one class each, on its
  // identity route
  task test_class_weights_large();
    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    largew_check_age_limit();
    weight_target = cfg.num_ports - 1;
    weight_dst_id = weight_target;
    weight_queue = WEIGHT_QUEUE;
    for (int c = 0; c < NUM_CLASSES; c++) largew_ports[c] = c * cfg.num_ports / NUM_CLASSES;
    largew_settings("LARGEW", largew_values, '{1, 1});
  endtask

  // ID 40 is routed to one egress X alone, in a random slot of its entry,
  // and ports X+1 to X+4 keep eight messages each waiting for it, one class
  // a port
  task agedw_start(string tag);
    int slot;
    int cand[4];

    weight_target = env.rng.below(cfg.num_ports);
    slot = env.rng.below(4);
    for (int k = 0; k < 4; k++) cand[k] = (k == slot) ? weight_target : env.rng.below(cfg.num_ports);
    plan_identity_routes();
    route_plan[AGEDW_ID] = route_value(cand[0], cand[1], cand[2], cand[3], 1 << slot);
    start_switch(1'b0);
    set_sinks(0, 0);
    set_stalls(0, 1);
    largew_check_age_limit();
    weight_dst_id = AGEDW_ID;
    weight_queue = AGEDW_QUEUE;
    for (int c = 0; c < NUM_CLASSES; c++) largew_ports[c] = (weight_target + 1 + c) % cfg.num_ports;
    $display("%s build %s: ID %0d to egress %0d alone (ROUTE slot %0d), sources %0d %0d %0d %0d",
             tag, cfg.name, AGEDW_ID, weight_target, slot, largew_ports[0], largew_ports[1],
             largew_ports[2], largew_ports[3]);
  endtask

  task test_class_weights_aged();
    agedw_start("AGEDW");
    largew_settings("AGEDW", agedw_values, '{1, 1, 1, 1, 1});
  endtask

  // Requests at 255 beside three classes at 1, so that a round of about
  // 260 flits is near the reset value of AGE_LIMIT (16 ticks of 16 cycles).
  // The setting runs from reset and after a setting of three weights at
  // 255, with data of one and then of four payload flits.
  task test_class_weights_aged_low();
    agedw_start("AGEDL");
    largew_settings("AGEDL", agedw_low_values, agedw_low_lengths);
  endtask
