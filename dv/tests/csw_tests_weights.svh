// Class weights at one egress with the classes entering through one first-stage element

  // Every source keeps FAB_WEIGHT_QUEUE messages waiting for ID 40, which
  // has one candidate. Each class's share of the egress's tx flits is
  // counted from FAB_WEIGHT_SETTLE cycles after every class began waiting,
  // over FAB_WEIGHT_WINDOW cycles, and must be within FAB_WEIGHT_TOLERANCE
  // points of its weight over the sum (interface specification, Egress
  // arbitration).
  localparam int FAB_WEIGHT_ID = 40;
  localparam int FAB_WEIGHT_QUEUE = 8;
  localparam int FAB_WEIGHT_SETTLE = 300;
  localparam int FAB_WEIGHT_WINDOW = 2000;
  localparam real FAB_WEIGHT_TOLERANCE = 2.0;
  localparam int FAB_WEIGHT_LAYOUTS = 3;

  // Every source presents a header on rx well within this many cycles
  localparam int FAB_WEIGHT_START_LIMIT = 200;

  logic [31:0] fab_weight_values[6] = '{32'h0001_0108, 32'h0101_0801, 32'h0108_0101,
                                        32'h0801_0101, 32'h0404_0404, 32'h0403_0201};
  string       fab_weight_names[FAB_WEIGHT_LAYOUTS] = '{"one element", "two request ports",
                                                        "request port apart"};

  // Input element k of the multistage fabric serves ports 8k to 8k+7
  // (fabric specification), so ports 9 to 13 share element 1. With the
  // request port apart, requests come from port 16 of element 2 and the
  // other classes from ports 24 to 26 of element 3 at 32 ports, and at 16
  // ports from port 0 of element 0 beside ports 10 to 12. The 8-port build
  // has no fabric and takes the same pattern from egress 0.
  function void fab_weight_layout(int layout);
    int first = (cfg.num_ports >= 16) ? 9 : 1;
    weight_target = first - 1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      weight_sources[c].delete();
      weight_sources[c].push_back(first + c);
    end
    if (layout == 1) weight_sources[CLS_REQ].push_back(first + NUM_CLASSES);
    if (layout == 2) begin
      weight_sources[CLS_REQ].delete();
      if (cfg.num_ports >= 32) begin
        weight_sources[CLS_REQ].push_back(16);
        for (int c = 1; c < NUM_CLASSES; c++) begin
          weight_sources[c].delete();
          weight_sources[c].push_back(24 + c - 1);
        end
      end else if (cfg.num_ports >= 16) begin
        weight_sources[CLS_REQ].push_back(0);
      end else begin
        weight_sources[CLS_REQ].push_back(first + NUM_CLASSES + 1);
      end
    end
  endfunction

  function longint fab_weight_rx(int cls);
    longint flits = 0;
    for (int i = 0; i < weight_sources[cls].size(); i++) begin
      flits += env.model.rx_flits[weight_sources[cls][i]];
    end
    return flits;
  endfunction

  // One case: sources start from idle, the shares are counted and checked,
  // then the sources stop and the switch drains. Returns the largest
  // distance from a weighted share.
  task fab_weight_case(int layout, logic [31:0] value, output real worst);
    longint rx_base[NUM_CLASSES];
    longint rx_start[NUM_CLASSES];
    longint tx_start[NUM_CLASSES];
    longint count[NUM_CLASSES];
    int     weight[NUM_CLASSES];
    int     sum = 0;
    longint total = 0;
    longint began;
    longint window_start;
    bit     waiting;
    string  line = "";
    string  ports = "";

    worst = 0.0;
    fab_weight_layout(layout);
    apb_write(env.reg_class_weight, value);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      rx_base[c] = fab_weight_rx(c);
      ports = {ports, $sformatf("%s%0d", c == 0 ? "" : " / ", weight_sources[c][0])};
      for (int i = 1; i < weight_sources[c].size(); i++) begin
        ports = {ports, $sformatf(",%0d", weight_sources[c][i])};
      end
    end

    // The classes begin waiting once each has a flit in the switch
    began = env.cycle;
    do begin
      weight_cycles(1);
      waiting = 1'b1;
      for (int c = 0; c < NUM_CLASSES; c++) if (fab_weight_rx(c) == rx_base[c]) waiting = 1'b0;
    end while (!waiting && env.cycle < began + FAB_WEIGHT_START_LIMIT && !env.hung);
    if (!waiting) begin
      csw_log::error($sformatf("%s, CLASS_WEIGHT %08h: a class had no flit on rx %0d cycles after its sources started",
                               fab_weight_names[layout], value, FAB_WEIGHT_START_LIMIT));
      worst = 100.0;
      return;
    end
    began = env.cycle;

    weight_cycles(FAB_WEIGHT_SETTLE);
    window_start = env.cycle;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      tx_start[c] = env.port[weight_target].rcvd_cls_flits[c];
      rx_start[c] = fab_weight_rx(c);
    end
    weight_cycles(FAB_WEIGHT_WINDOW);

    // A weight of 0 counts as 1
    for (int c = 0; c < NUM_CLASSES; c++) begin
      weight[c] = int'(value[8*c+:8]);
      if (weight[c] == 0) weight[c] = 1;
      sum += weight[c];
      count[c] = env.port[weight_target].rcvd_cls_flits[c] - tx_start[c];
      total += count[c];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real share = (total == 0) ? 0.0 : 100.0 * real'(count[c]) / real'(total);
      real want = 100.0 * real'(weight[c]) / real'(sum);
      real off = (share > want) ? share - want : want - share;
      real rx_rate = real'(fab_weight_rx(c) - rx_start[c]) / real'(FAB_WEIGHT_WINDOW);
      line = {line, $sformatf(" class %0d %0.1f%% (target %0.1f%%, rx %0.2f flits a cycle)",
                              c, share, want, rx_rate)};
      if (off > worst) worst = off;
      if (off > FAB_WEIGHT_TOLERANCE) begin
        csw_log::error($sformatf("%s, CLASS_WEIGHT %08h: class %0d took %0.1f%% of the %0d flits on tx %0d in cycles %0d to %0d, expected %0.1f%% within %0.1f points",
                                 fab_weight_names[layout], value, c, share, total, weight_target,
                                 window_start, env.cycle, want, FAB_WEIGHT_TOLERANCE));
      end
    end
    $display("FAB_WEIGHTS build %s %s (rx %s to tx %0d) CLASS_WEIGHT %08h, %0d flits in cycles %0d to %0d after the classes began waiting:%s",
             cfg.name, fab_weight_names[layout], ports, weight_target, value, total,
             window_start - began, env.cycle - began, line);

    for (int c = 0; c < NUM_CLASSES; c++) weight_sources[c].delete();
    drain();
  endtask

  task test_fab_class_weights();
    real worst = 0.0;
    string worst_case = "none";

    plan_identity_routes();
    route_plan[FAB_WEIGHT_ID] = route_value(cfg.num_ports >= 16 ? 8 : 0, 0, 0, 0, 4'b0001);
    start_switch(1'b0);
    set_sinks(0, 0);
    set_stalls(0, 1);
    weight_dst_id = FAB_WEIGHT_ID;
    weight_queue = FAB_WEIGHT_QUEUE;

    for (int layout = 0; layout < FAB_WEIGHT_LAYOUTS && !env.hung; layout++) begin
      foreach (fab_weight_values[s]) begin
        real off;
        fab_weight_case(layout, fab_weight_values[s], off);
        if (off > worst) begin
          worst = off;
          worst_case = $sformatf("%s, CLASS_WEIGHT %08h", fab_weight_names[layout],
                                 fab_weight_values[s]);
        end
      end
    end
    $display("FAB_WEIGHTS build %s: largest distance from the weighted share %0.1f points (%s), tolerance %0.1f",
             cfg.name, worst, worst_case, FAB_WEIGHT_TOLERANCE);
    end_checks();
  endtask
