// Unit testbench of the class order of csw_alloc_credit
//
// A model of the deficit round robin, written from the rule of the
// allocator document (Class order), is charged with every grant and gives
// the order that the output must show in the next cycle: classes with
// deficit first, then going round from the turn. Grants go to the first
// requesting class of the order, or to any class with room as an aged grant
// may, and weights are drawn over the whole register range with 0 and 255
// often, and change now and then.
//
// A test whose name ends in "aged" keeps every class asking in every cycle
// with CLASS_WEIGHT 0x01FFFFFF, as class_weights_large does at the top
// level, and grants a data message out of the order whenever data has waited
// AGED_CYCLES, as an ingress head older than the reset AGE_LIMIT of 16 ticks
// is. Over the measured cycles each class must take its weight over the sum
// within 2 points (interface specification, Egress arbitration).

module csw_alloc_credit_tb
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned NUM_CAND = 4
);

  localparam int NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int MAX_DEBT = MAX_MSG_FLITS - 1;
  localparam int MAX_ERRORS = 20;
  localparam int AGED_CYCLES = 16 * TICK_CYCLES;
  localparam int AGED_SETTLE = 300;
  localparam int AGED_SPAN = 4000;
  localparam real AGED_TOLERANCE = 2.0;

  logic clk;
  logic rst_n;
  buf_crd_t crd;
  logic gnt_valid;
  logic [NUM_CAND-1:0] cand_gnt;
  cls_e cand_cls[NUM_CAND];
  logic [VC_W-1:0] cand_vc[NUM_CAND];
  logic [LEN_W-1:0] cand_len[NUM_CAND];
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
      .cand_aged_i ('0),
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

  // Returns whether the charge starts a round both before and after it
  function automatic bit charge(int cls, int flits);
    bit spent = 1'b1;
    bit early = deficit[cls] <= 0;
    if (early) new_round();
    deficit[cls] -= flits;
    if (deficit[cls] < -MAX_DEBT) deficit[cls] = -MAX_DEBT;
    for (int c = 0; c < NUM_CLASSES; c++) if (deficit[c] > 0) spent = 1'b0;
    if (spent) new_round();
    turn = (deficit[cls] > 0) ? cls : (cls + 1) % NUM_CLASSES;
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
  int skipped;
  int double_rounds;
  int long_grants;
  int aged_grants;
  int weight_changes;
  int cyc;
  string test_name;
  int seed;
  int cycles;
  int change_every;
  bit aged_case;
  int data_since;
  longint class_flits[NUM_CLASSES];

  // The grant of the last cycle, which the output charges in this cycle, and
  // the grant of this cycle
  bit charge_valid, pending_valid;
  int charge_cls, charge_flits, pending_cls, pending_flits;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cyc, text);
  endfunction

  // The order that the output shows in this cycle must be the model's after
  // every grant up to the last cycle, the last one charged as a single flit
  // with the weights that the output saw in that cycle. After a multi-flit
  // grant the output is busy and the order is not used.
  function automatic void check_order();
    int saved_deficit[NUM_CLASSES];
    int saved_turn;
    bit twice;
    if (pending_valid && pending_flits != 1) begin
      skipped++;
      return;
    end
    saved_deficit = deficit;
    saved_turn = turn;
    twice = 1'b0;
    if (pending_valid) twice = charge(pending_cls, 1);
    if (twice) begin
      double_rounds++;
    end else begin
      checked++;
      for (int a = 0; a < NUM_CLASSES; a++) begin
        for (int b = 0; b < NUM_CLASSES; b++) begin
          if (a != b && class_over[a][b] !== model_over(a, b)) begin
            fail($sformatf("class %0d over %0d is %b, the model's order (deficits %0d %0d %0d %0d, turn %0d, weights %h) gives %b",
                           a, b, class_over[a][b], deficit[0], deficit[1], deficit[2], deficit[3], turn,
                           weights, model_over(a, b)));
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

  // A grant to the first requesting class in the shown order, or to any class
  // with room as an aged head would have it
  function automatic void drive_grant();
    logic [NUM_CLASSES-1:0] asking;
    int cls;
    int cand;
    int len;
    gnt_valid = 1'b0;
    cand_gnt = '0;
    for (int k = 0; k < NUM_CAND; k++) begin
      cand_cls[k] = cls_e'(urand(NUM_CLASSES));
      cand_vc[k] = VC_W'(urand(VCS_PER_CLASS));
      cand_len[k] = (cand_cls[k] == CLS_DAT) ? LEN_W'(urand(MAX_PAYLOAD_FLITS + 1)) : '0;
    end
    if (busy > 0) begin
      busy--;
      return;
    end
    for (int c = 0; c < NUM_CLASSES; c++) asking[c] = room_any[c] && (aged_case || urand(4) != 0);
    if (asking == '0 || (!aged_case && urand(8) == 0)) return;
    cls = -1;
    if (aged_case && data_since >= AGED_CYCLES && room_any[CLS_DAT]) begin
      cls = int'(CLS_DAT);
      aged_grants++;
    end else if (!aged_case && urand(10) == 0) begin
      cls = urand(NUM_CLASSES);
      if (!room_any[cls]) return;
      aged_grants++;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        bit first = asking[c];
        for (int d = 0; d < NUM_CLASSES; d++) begin
          if (d != c && asking[d] && class_over[d][c]) first = 1'b0;
        end
        if (first) cls = c;
      end
    end
    cand = urand(NUM_CAND);
    len = (cls == int'(CLS_DAT)) ? urand(MAX_PAYLOAD_FLITS + 1) : 0;
    if (aged_case && cls == int'(CLS_DAT)) len = 1 + urand(MAX_PAYLOAD_FLITS);
    if (cls == int'(CLS_DAT)) data_since = 0;
    if (cyc >= AGED_SETTLE && cyc < AGED_SETTLE + AGED_SPAN) class_flits[cls] += len + 1;
    gnt_valid = 1'b1;
    cand_gnt[cand] = 1'b1;
    cand_cls[cand] = cls_e'(cls);
    cand_vc[cand] = low_vc[cls];
    cand_len[cand] = LEN_W'(len);
    outstanding[cls * VCS_PER_CLASS + int'(low_vc[cls])] += len + 1;
    busy = len;
    if (len != 0) long_grants++;
  endfunction

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "credit_order";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    aged_case = test_name.len() >= 4 && test_name.substr(test_name.len() - 4, test_name.len() - 1) == "aged";
    cycles = aged_case ? AGED_SETTLE + AGED_SPAN : 200000;
    change_every = aged_case ? cycles + 1 : 97;
    data_since = 0;
    for (int c = 0; c < NUM_CLASSES; c++) class_flits[c] = 0;
    errors = 0;
    checked = 0;
    skipped = 0;
    double_rounds = 0;
    aged_grants = 0;
    long_grants = 0;
    weight_changes = 0;
    busy = 0;
    charge_valid = 1'b0;
    pending_valid = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) outstanding[v] = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      deficit[c] = 0;
      weights[c] = draw_weight();
    end
    if (aged_case) weights = 32'h01ff_ffff;
    turn = 0;
    gnt_valid = 1'b0;
    cand_gnt = '0;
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

    for (cyc = 0; cyc < cycles && errors < MAX_ERRORS; cyc++) begin
      @(negedge clk);
      check_order();

      // New weights now and then, one class or all four, and in some
      // stretches in every cycle
      data_since++;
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
      if (charge_valid) void'(charge(charge_cls, charge_flits));
      charge_valid = gnt_valid;
      if (gnt_valid) begin
        for (int k = 0; k < NUM_CAND; k++) begin
          if (cand_gnt[k]) begin
            charge_cls = int'(cand_cls[k]);
            charge_flits = int'(cand_len[k]) + 1;
          end
        end
      end
      pending_valid = charge_valid;
      pending_cls = charge_cls;
      pending_flits = charge_flits;
    end

    $display("%s: %0d cycles, %0d orders checked, %0d left out after a multi-flit grant, %0d after a charge with two rounds, %0d aged grants, %0d multi-flit grants, %0d weight changes",
             test_name, cyc, checked, skipped, double_rounds, aged_grants, long_grants, weight_changes);
    if (checked < cycles / 2) fail("fewer than half the cycles were checked");
    if (aged_case) begin
      automatic longint total = 0;
      automatic int sum = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        total += class_flits[c];
        sum += counted(c);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        automatic real share = 100.0 * real'(class_flits[c]) / real'(total);
        automatic real want = 100.0 * real'(counted(c)) / real'(sum);
        $display("%s: class %0d took %0d of %0d flits in cycles %0d to %0d, %0.1f%% against %0.1f%%",
                 test_name, c, class_flits[c], total, AGED_SETTLE, AGED_SETTLE + AGED_SPAN, share, want);
        if (share - want > AGED_TOLERANCE || want - share > AGED_TOLERANCE) begin
          fail($sformatf("class %0d took %0.1f%% of the output's flits with CLASS_WEIGHT %h, expected %0.1f%% within %0.1f points",
                         c, share, weights, want, AGED_TOLERANCE));
        end
      end
    end
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
