// Class weights near the top of their range, included in the csw_tests class

  // One rx port a class keeps messages waiting for one egress at the full rx
  // rate, and every partner returns each credit at once. The egress's tx
  // flits are counted by class in steps of LARGEW_STEP cycles, and every
  // window of LARGEW_WINDOW cycles that starts LARGEW_SETTLE cycles or more
  // after the sources began, up to LARGEW_SPAN cycles later, must give each
  // class its weight over the sum within the tolerance (interface
  // specification, Egress arbitration).
  localparam int LARGEW_SETTLE = 300;
  localparam int LARGEW_WINDOW = 2000;
  localparam int LARGEW_STEP = 50;
  localparam int LARGEW_SPAN = 2000;
  localparam int LARGEW_SAMPLES = (LARGEW_WINDOW + LARGEW_SPAN) / LARGEW_STEP + 1;
  localparam real LARGEW_TOLERANCE = 2.0;

  logic [31:0] largew_values[2] = '{32'h01ff_ffff, 32'hffff_ffff};

  task test_class_weights_large();
    real worst = 0.0;
    string worst_case = "none";

    start_switch();
    set_sinks(0, 0);
    set_stalls(0, 1);
    weight_target = cfg.num_ports - 1;
    weight_dst_id = weight_target;
    weight_queue = WEIGHT_QUEUE;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      weight_sources[c].delete();
      weight_sources[c].push_back(c * cfg.num_ports / NUM_CLASSES);
    end

    foreach (largew_values[s]) begin
      longint sample[LARGEW_SAMPLES][NUM_CLASSES];
      int     weight[NUM_CLASSES];
      int     sum = 0;
      real    setting_worst = 0.0;
      int     setting_from = 0;

      // Sources start from an idle switch with the new weights
      for (int c = 0; c < NUM_CLASSES; c++) weight_sources[c].delete();
      drain();
      apb_write(env.reg_class_weight, largew_values[s]);
      for (int c = 0; c < NUM_CLASSES; c++) begin
        weight_sources[c].push_back(c * cfg.num_ports / NUM_CLASSES);
        weight[c] = int'(largew_values[s][8*c+:8]);
        if (weight[c] == 0) weight[c] = 1;
        sum += weight[c];
      end

      weight_cycles(LARGEW_SETTLE);
      for (int k = 0; k < LARGEW_SAMPLES; k++) begin
        if (k != 0) weight_cycles(LARGEW_STEP);
        for (int c = 0; c < NUM_CLASSES; c++) sample[k][c] = env.port[weight_target].rcvd_cls_flits[c];
      end

      // Every window of the span
      for (int k = 0; k + LARGEW_WINDOW / LARGEW_STEP < LARGEW_SAMPLES; k++) begin
        int     last = k + LARGEW_WINDOW / LARGEW_STEP;
        longint total = 0;
        for (int c = 0; c < NUM_CLASSES; c++) total += sample[last][c] - sample[k][c];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          real share = (total == 0) ? 0.0 : 100.0 * real'(sample[last][c] - sample[k][c]) / real'(total);
          real want = 100.0 * real'(weight[c]) / real'(sum);
          real off = (share > want) ? share - want : want - share;
          if (off > setting_worst) begin
            setting_worst = off;
            setting_from = LARGEW_SETTLE + k * LARGEW_STEP;
          end
          if (off > LARGEW_TOLERANCE) begin
            csw_log::error($sformatf("CLASS_WEIGHT %08h: class %0d took %0.1f%% of the %0d flits on tx %0d in the window from %0d to %0d cycles after the sources began, expected %0.1f%% within %0.1f points",
                                     largew_values[s], c, share, total, weight_target,
                                     LARGEW_SETTLE + k * LARGEW_STEP,
                                     LARGEW_SETTLE + last * LARGEW_STEP, want, LARGEW_TOLERANCE));
          end
        end
      end
      // Shares over the whole span, for comparison
      begin
        longint span_total = 0;
        string  line = "";
        for (int c = 0; c < NUM_CLASSES; c++) span_total += sample[LARGEW_SAMPLES-1][c] - sample[0][c];
        for (int c = 0; c < NUM_CLASSES; c++) begin
          line = {line, $sformatf(" class %0d %0.1f%% (target %0.1f%%)", c,
                                  (span_total == 0) ? 0.0 :
                                  100.0 * real'(sample[LARGEW_SAMPLES-1][c] - sample[0][c]) / real'(span_total),
                                  100.0 * real'(weight[c]) / real'(sum))};
        end
        $display("LARGEW build %s CLASS_WEIGHT %08h: largest distance from the weighted share %0.1f points, in the window from %0d cycles after the sources began; over all %0d cycles:%s",
                 cfg.name, largew_values[s], setting_worst, setting_from,
                 LARGEW_WINDOW + LARGEW_SPAN, line);
      end
      if (setting_worst > worst) begin
        worst = setting_worst;
        worst_case = $sformatf("CLASS_WEIGHT %08h", largew_values[s]);
      end
    end
    for (int c = 0; c < NUM_CLASSES; c++) weight_sources[c].delete();
    $display("LARGEW build %s: largest distance from the weighted share %0.1f points (%s), tolerance %0.1f",
             cfg.name, worst, worst_case, LARGEW_TOLERANCE);
    end_checks();
  endtask
