// Unit testbench of the class order of csw_alloc_credit
//
// A model of the deficit round robin, written from the rule of the
// allocator document (Class order), is charged with every grant and gives
// the order that the output must show in the next cycle: classes with
// deficit first, then going round from the turn. Grants go to the first
// requesting class of the order, or now and then to any class with room as
// an aged grant, which is charged without a new round while some class has
// deficit and leaves the turn where it was. Weights are drawn over the whole
// register range with 0 and 255 often, and change now and then.
//
// The case named rounds draws every weight from 0 to 2 and makes three grants
// in four aged, mostly of classes that the model shows without deficit, so
// that debts build up. A round can then leave every class without deficit,
// so aged grants are made with no class holding deficit, and a charge can
// start a round both before and after it, which the order leaves out.
//
// The cases named aged keep every class asking in every cycle with heavy
// weights, and grant a class at the aged level whenever its head has waited
// AGE_CYCLES since its last grant, as an ingress head older than the reset
// AGE_LIMIT of 16 ticks is. Over every window of 100 times the largest
// weight (at least 2,000 cycles) that starts 300 cycles or more after the
// start, each class must take its weight over the sum within 2 points
// (interface specification, Egress arbitration).

module csw_alloc_credit_tb
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned NUM_CAND = 4
);

  localparam int NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int MAX_DEBT = MAX_MSG_FLITS - 1;
  localparam int MAX_ERRORS = 20;
  localparam int AGE_CYCLES = int'(CSR_CTRL_RESET.age_limit) * TICK_CYCLES;
  localparam int AGED_SETTLE = 300;
  localparam int AGED_MIN_WINDOW = 2000;
  localparam int AGED_SLIDE = 1000;
  localparam real AGED_TOLERANCE = 2.0;

  logic clk;
  logic rst_n;
  buf_crd_t crd;
  logic gnt_valid;
  logic [NUM_CAND-1:0] cand_gnt;
  cls_e cand_cls[NUM_CAND];
  logic [VC_W-1:0] cand_vc[NUM_CAND];
  logic [LEN_W-1:0] cand_len[NUM_CAND];
  logic [NUM_CAND-1:0] cand_aged;
  class_weight_t weights;
  logic [NUM_CLASSES-1:0][VCS_PER_CLASS-1:0] room;
  logic [NUM_CLASSES-1:0] room_any;
  logic [NUM_CLASSES-1:0][VC_W-1:0] low_vc;
  logic [NUM_CLASSES-1:0][NUM_CLASSES-1:0] class_over;

  csw_alloc_credit #(
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .NUM_CAND     (NUM_CAND)
  ) dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .crd_i       (crd),
      .gnt_valid_i (gnt_valid),
      .cand_gnt_i  (cand_gnt),
      .cand_cls_i  (cand_cls),
      .cand_vc_i   (cand_vc),
      .cand_len_i  (cand_len),
      .cand_aged_i (cand_aged),
      .weight_i    (weights),
      .room_o      (room),
      .room_any_o  (room_any),
      .low_vc_o    (low_vc),
      .class_over_o(class_over)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Random numbers
  longint unsigned rng_state;

  function automatic int urand(int n);
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'((rng_state >> 33) % longint'(n));
  endfunction

  function automatic logic [CLASS_WEIGHT_W-1:0] draw_weight();
    if (rounds_case) return CLASS_WEIGHT_W'(urand(3));
    case (urand(6))
      0: return 8'd0;
      1: return 8'd255;
      2: return CLASS_WEIGHT_W'(1 + urand(MAX_MSG_FLITS + 1));
      3: return CLASS_WEIGHT_W'(250 + urand(6));
      default: return CLASS_WEIGHT_W'(urand(256));
    endcase
  endfunction

  // Model of the class order
  int deficit[NUM_CLASSES];
  int turn;

  function automatic int counted(int c);
    return (weights[c] == '0) ? 1 : int'(weights[c]);
  endfunction

  function automatic void new_round();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit[c] = counted(c) + ((deficit[c] < 0) ? deficit[c] : 0);
    end
  endfunction

  function automatic bit any_deficit();
    for (int c = 0; c < NUM_CLASSES; c++) if (deficit[c] > 0) return 1'b1;
    return 1'b0;
  endfunction

  // A plain grant starts a round first when its class has no deficit, an
  // aged grant only when no class has any. Returns whether the charge starts
  // a round both before and after it.
  function automatic bit charge(int cls, int flits, bit aged);
    bit early;
    bit spent;
    early = aged ? !any_deficit() : deficit[cls] <= 0;
    if (early) new_round();
    deficit[cls] -= flits;
    if (deficit[cls] < -MAX_DEBT) deficit[cls] = -MAX_DEBT;
    spent = !any_deficit();
    if (spent) new_round();
    if (!aged) turn = (deficit[cls] > 0) ? cls : (cls + 1) % NUM_CLASSES;
    return early && spent;
  endfunction

  function automatic bit model_over(int a, int b);
    if ((deficit[a] > 0) != (deficit[b] > 0)) return deficit[a] > 0;
    return ((a - turn + NUM_CLASSES) % NUM_CLASSES) < ((b - turn + NUM_CLASSES) % NUM_CLASSES);
  endfunction

  // Flits granted and not yet freed per VC
  int outstanding[NUM_VCS];
  int busy;
  int errors;
  int checked;
  int checked_after_aged;
  int checked_aged_none;
  int skipped;
  int double_rounds;
  int long_grants;
  int aged_grants;
  int weight_changes;
  int cyc;
  string test_name;
  string test_kind;
  int seed;
  int cycles;
  int change_every;
  bit aged_case;
  bit rounds_case;

  // Aged cases: cycles since each class was last granted, the next class of
  // the aged turns, the measured window and the class of the flit that the
  // output takes in each cycle (-1 for none)
  int waited[NUM_CLASSES];
  int aged_next;
  int window;
  int flit_class[];

  // The grant of the last cycle, which the output charges in this cycle, and
  // the grant of this cycle
  bit charge_valid, pending_valid;
  bit charge_aged, pending_aged;
  int charge_cls, charge_flits, pending_cls, pending_flits;

  // The run goes on past the error limit, so that the aged cases still
  // print their shares, but its messages stop there
  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("cycle %0d: %s", cyc, text);
  endfunction

  // The order that the output shows in this cycle must be the model's after
  // every grant up to the last cycle, the last one charged as a single flit
  // of its level with the weights that the output saw in that cycle. After a
  // multi-flit grant the output is busy and the order is not used.
  function automatic void check_order();
    int saved_deficit[NUM_CLASSES];
    int saved_turn;
    bit twice;
    bit none;
    if (pending_valid && pending_flits != 1) begin
      skipped++;
      return;
    end
    saved_deficit = deficit;
    saved_turn = turn;
    twice = 1'b0;
    none = pending_valid && pending_aged && !any_deficit();
    if (pending_valid) twice = charge(pending_cls, 1, pending_aged);
    if (twice) begin
      double_rounds++;
    end else begin
      checked++;
      if (pending_valid && pending_aged) checked_after_aged++;
      if (none) checked_aged_none++;
      for (int a = 0; a < NUM_CLASSES; a++) begin
        for (int b = 0; b < NUM_CLASSES; b++) begin
          if (a != b && class_over[a][b] !== model_over(a, b)) begin
            fail($sformatf("class %0d over %0d is %b, the model's order (deficits %0d %0d %0d %0d, turn %0d, weights %h%s) gives %b",
                           a, b, class_over[a][b], deficit[0], deficit[1], deficit[2], deficit[3], turn,
                           weights, (pending_valid && pending_aged) ? ", after an aged grant" : "",
                           model_over(a, b)));
          end
        end
      end
    end
    deficit = saved_deficit;
    turn = saved_turn;
  endfunction

  // Return a freed flit now and then, and keep the credit model's contract
  function automatic void drive_credit();
    int v;
    crd = '0;
    if (!aged_case && urand(4) == 0) return;
    v = urand(NUM_VCS);
    for (int k = 0; k < NUM_VCS; k++) begin
      int w = (v + k) % NUM_VCS;
      if (outstanding[w] > 0) begin
        crd.valid = 1'b1;
        crd.cls = cls_e'(w / VCS_PER_CLASS);
        crd.vc = VC_W'(w % VCS_PER_CLASS);
        outstanding[w]--;
        return;
      end
    end
  endfunction

  // Class of an aged grant in the aged cases: the next class in turn whose
  // head has waited the age limit and that has room, -1 for none
  function automatic int aged_class();
    for (int k = 0; k < NUM_CLASSES; k++) begin
      int c = (aged_next + k) % NUM_CLASSES;
      if (waited[c] >= AGE_CYCLES && room_any[c]) return c;
    end
    return -1;
  endfunction

  // A class without deficit in the model, or any class when all have some
  function automatic int spent_class();
    int start = urand(NUM_CLASSES);
    for (int k = 0; k < NUM_CLASSES; k++) begin
      int c = (start + k) % NUM_CLASSES;
      if (deficit[c] <= 0) return c;
    end
    return start;
  endfunction

  // A grant to the first requesting class in the shown order, or to any
  // class with room as an aged head would have it. The aged flags of the
  // candidates that are not granted are random, because only the granted
  // one counts.
  function automatic void drive_grant();
    logic [NUM_CLASSES-1:0] asking;
    int cls;
    int cand;
    int len;
    bit aged;
    gnt_valid = 1'b0;
    cand_gnt = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      cand_cls[k] = cls_e'(urand(NUM_CLASSES));
      cand_vc[k] = VC_W'(urand(VCS_PER_CLASS));
      cand_len[k] = (cand_cls[k] == CLS_DAT) ? LEN_W'(urand(MAX_PAYLOAD_FLITS + 1)) : '0;
      cand_aged[k] = urand(2) == 0;
    end
    if (busy > 0) begin
      busy--;
      return;
    end
    for (int c = 0; c < NUM_CLASSES; c++) asking[c] = room_any[c] && (aged_case || urand(4) != 0);
    if (asking == '0 || (!aged_case && urand(8) == 0)) return;
    cls = -1;
    aged = 1'b0;
    if (aged_case) begin
      cls = aged_class();
      aged = cls >= 0;
      if (aged) aged_next = (cls + 1) % NUM_CLASSES;
    end else if (rounds_case ? urand(4) != 0 : urand(10) == 0) begin
      cls = rounds_case ? spent_class() : urand(NUM_CLASSES);
      if (!room_any[cls]) return;
      aged = 1'b1;
    end
    if (cls < 0) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit first = asking[c];
        for (int d = 0; d < NUM_CLASSES; d++) begin
          if (d != c && asking[d] && class_over[d][c]) first = 1'b0;
        end
        if (first) cls = c;
      end
    end
    if (aged) aged_grants++;
    cand = urand(NUM_CAND);
    len = (cls == int'(CLS_DAT)) ? urand(MAX_PAYLOAD_FLITS + 1) : 0;
    if (aged_case && cls == int'(CLS_DAT)) len = 1 + urand(MAX_PAYLOAD_FLITS);
    if (aged_case) begin
      waited[cls] = 0;
      for (int k = 0; k <= len; k++) flit_class[cyc+k] = cls;
    end
    gnt_valid = 1'b1;
    cand_gnt[cand] = 1'b1;
    cand_cls[cand] = cls_e'(cls);
    cand_vc[cand] = low_vc[cls];
    cand_len[cand] = LEN_W'(len);
    cand_aged[cand] = aged;
    outstanding[cls * VCS_PER_CLASS + int'(low_vc[cls])] += len + 1;
    busy = len;
    if (len != 0) long_grants++;
  endfunction

  // Shares of the aged cases over every window of the measured length that
  // starts from AGED_SETTLE to AGED_SETTLE + AGED_SLIDE. The whole stretch
  // and each class's worst window are printed, and a class fails when any
  // window misses.
  function automatic void check_shares();
    int count[NUM_CLASSES];
    int whole[NUM_CLASSES];
    int total;
    int whole_total;
    int sum;
    int misses[NUM_CLASSES];
    real want[NUM_CLASSES];
    real worst_off[NUM_CLASSES];
    real worst_share[NUM_CLASSES];
    int worst_start[NUM_CLASSES];
    sum = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      sum += counted(c);
      count[c] = 0;
      whole[c] = 0;
      misses[c] = 0;
      worst_off[c] = -1.0;
      worst_share[c] = 0.0;
      worst_start[c] = AGED_SETTLE;
    end
    for (int c = 0; c < NUM_CLASSES; c++) want[c] = 100.0 * real'(counted(c)) / real'(sum);
    for (int t = AGED_SETTLE; t < AGED_SETTLE + window; t++) begin
      if (flit_class[t] >= 0) count[flit_class[t]]++;
    end
    for (int t = AGED_SETTLE; t < cycles; t++) begin
      if (flit_class[t] >= 0) whole[flit_class[t]]++;
    end
    for (int start = AGED_SETTLE; start <= AGED_SETTLE + AGED_SLIDE; start++) begin
      if (start > AGED_SETTLE) begin
        if (flit_class[start-1] >= 0) count[flit_class[start-1]]--;
        if (flit_class[start+window-1] >= 0) count[flit_class[start+window-1]]++;
      end
      total = 0;
      for (int c = 0; c < NUM_CLASSES; c++) total += count[c];
      for (int c = 0; c < NUM_CLASSES; c++) begin
        real share = (total == 0) ? 0.0 : 100.0 * real'(count[c]) / real'(total);
        real off = (share > want[c]) ? share - want[c] : want[c] - share;
        if (off > worst_off[c]) begin
          worst_off[c] = off;
          worst_share[c] = share;
          worst_start[c] = start;
        end
        if (off > AGED_TOLERANCE) misses[c]++;
      end
    end
    whole_total = 0;
    for (int c = 0; c < NUM_CLASSES; c++) whole_total += whole[c];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      $display("%s: class %0d took %0.1f%% of %0d flits in cycles %0d to %0d against %0.1f%%, %0.1f%% in its worst window of %0d cycles (from cycle %0d)",
               test_name, c, 100.0 * real'(whole[c]) / real'(whole_total), whole_total,
               AGED_SETTLE, cycles - 1, want[c], worst_share[c], window, worst_start[c]);
      if (misses[c] != 0) begin
        errors++;
        $error("class %0d missed %0.1f%% by more than %0.1f points in %0d of %0d windows of %0d cycles with CLASS_WEIGHT %h, by %0.1f points at worst",
               c, want[c], AGED_TOLERANCE, misses[c], AGED_SLIDE + 1, window, weights, worst_off[c]);
      end
    end
  endfunction

  initial begin
    int heaviest;
    if (!$value$plusargs("test=%s", test_name)) test_name = "credit_order";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    test_kind = test_name;
    for (int k = 0; k < test_name.len(); k++) begin
      if (test_name[k] == "_") begin
        test_kind = test_name.substr(k + 1, test_name.len() - 1);
        break;
      end
    end
    rounds_case = test_kind == "rounds";
    aged_case = test_kind != "order" && !rounds_case;
    case (test_kind)
      "order", "rounds": weights = '0;
      // data ages while the other classes take their turns
      "aged": weights = 32'h01ff_ffff;
      // requests 8, snoops 158, responses 176, data 201
      "aged_mixed": weights = 32'hc9b0_9e08;
      // requests 182, snoops 11, responses 222, data 166
      "aged_uneven": weights = 32'ha6de_0bb6;
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    heaviest = 0;
    for (int c = 0; c < NUM_CLASSES; c++) if (counted(c) > heaviest) heaviest = counted(c);
    window = (100 * heaviest > AGED_MIN_WINDOW) ? 100 * heaviest : AGED_MIN_WINDOW;
    cycles = aged_case ? AGED_SETTLE + window + AGED_SLIDE : 200000;
    change_every = aged_case ? cycles + 1 : 97;
    if (aged_case) begin
      flit_class = new[cycles + MAX_MSG_FLITS];
      foreach (flit_class[t]) flit_class[t] = -1;
    end
    for (int c = 0; c < NUM_CLASSES; c++) waited[c] = 0;
    aged_next = 0;
    errors = 0;
    checked = 0;
    checked_after_aged = 0;
    checked_aged_none = 0;
    skipped = 0;
    double_rounds = 0;
    aged_grants = 0;
    long_grants = 0;
    weight_changes = 0;
    busy = 0;
    charge_valid = 1'b0;
    charge_aged = 1'b0;
    pending_valid = 1'b0;
    pending_aged = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) outstanding[v] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit[c] = 0;
      if (!aged_case) weights[c] = draw_weight();
    end
    turn = 0;
    gnt_valid = 1'b0;
    cand_gnt = '0;
    cand_aged = '0;
    crd = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      cand_cls[k] = CLS_REQ;
      cand_vc[k] = '0;
      cand_len[k] = '0;
    end
    $display("%s: seed %0d, %0d VCs per class, %0d candidates, first weights %h", test_name, seed,
             VCS_PER_CLASS, NUM_CAND, weights);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cyc = 0; cyc < cycles; cyc++) begin
      @(negedge clk);
      check_order();

      // New weights now and then, one class or all four, and in some
      // stretches in every cycle
      for (int c = 0; c < NUM_CLASSES; c++) waited[c]++;
      if (!aged_case && (cyc % change_every == 0 || (cyc / 5000) % 7 == 3)) begin
        weights[urand(NUM_CLASSES)] = draw_weight();
        if (urand(3) == 0) for (int k = 0; k < NUM_CLASSES; k++) weights[k] = draw_weight();
        weight_changes++;
      end
      drive_credit();
      drive_grant();

      // Past the edge: the output has charged the grant of the last cycle
      // with this cycle's weights, and registered this cycle's grant
      @(posedge clk);
      #1;
      if (charge_valid) void'(charge(charge_cls, charge_flits, charge_aged));
      charge_valid = gnt_valid;
      if (gnt_valid) begin
        for (int k = 0; k < NUM_CAND; k++) begin
          if (cand_gnt[k]) begin
            charge_cls = int'(cand_cls[k]);
            charge_flits = int'(cand_len[k]) + 1;
            charge_aged = cand_aged[k];
          end
        end
      end
      pending_valid = charge_valid;
      pending_aged = charge_aged;
      pending_cls = charge_cls;
      pending_flits = charge_flits;
    end

    $display("%s: %0d cycles, %0d orders checked (%0d after an aged grant, %0d of them with no class holding deficit), %0d left out after a multi-flit grant, %0d after a charge with two rounds, %0d aged grants, %0d multi-flit grants, %0d weight changes",
             test_name, cyc, checked, checked_after_aged, checked_aged_none, skipped, double_rounds,
             aged_grants, long_grants, weight_changes);
    if (checked < cycles / 2) fail("fewer than half the cycles were checked");
    if (rounds_case && (checked_aged_none == 0 || double_rounds == 0)) begin
      fail("no aged grant with no class holding deficit, or no charge with two rounds");
    end
    if (aged_case) check_shares();
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
