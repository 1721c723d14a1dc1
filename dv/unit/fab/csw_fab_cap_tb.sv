// Unit testbench of the queue caps of one fabric link with their class shares
//
// The testbench counts the flits of every (class, destination) queue behind
// the link from its own grants and credits, works out each class's share by
// division from the weights as the fabric document gives it (Queue caps),
// and predicts every open flag: a queue is open while its destination's
// queues hold fewer than OUTPUT_CAP flits and it holds fewer than its share,
// the share counting the other classes that hold flits there or wait at the
// sender. The flags are registered and see a grant two cycles late. The
// sender grants whenever a flag allows, which drives the queues to the
// largest sizes that the document gives for them. A test whose name ends in
// "bound" also holds the queues of one destination to the document's
// largest size for them, OUTPUT_CAP - 1 + 5.

module csw_fab_cap_tb
  import csw_pkg::*;
#(
    parameter int unsigned DEPTH = 40,
    parameter int unsigned CAP = 12,
    parameter int unsigned OUT_CAP = 20,
    parameter int unsigned NUM_OUT = 8
);

  localparam int OUT_W = $clog2(NUM_OUT);
  localparam int NUM_SETS = 2 ** (NUM_CLASSES - 1);
  localparam int SHARE_W = $clog2(CAP + 1);
  localparam int MAX_ERRORS = 20;
  // Largest sizes by the fabric document (Queue caps)
  localparam int QUEUE_BOUND = CAP + MAX_MSG_FLITS;
  localparam int PORT_BOUND = OUT_CAP - 1 + MAX_MSG_FLITS;

  logic clk;
  logic rst_n;
  class_weight_t weights;
  logic gnt_valid;
  cls_e gnt_cls;
  logic [OUT_W-1:0] gnt_out;
  logic [LEN_W-1:0] gnt_len;
  buf_crd_t crd;
  logic [OUT_W-1:0] crd_out;
  logic [NUM_CLASSES-1:0][NUM_OUT-1:0] waiting;
  logic [NUM_CLASSES-1:0][NUM_SETS-1:0][SHARE_W-1:0] share;
  logic [NUM_CLASSES-1:0][NUM_OUT-1:0] open;

  csw_fab_share #(
      .CAP    (CAP),
      .OUT_CAP(OUT_CAP)
  ) u_share (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .weight_i(weights),
      .share_o (share)
  );

  csw_fab_cap #(
      .DEPTH  (DEPTH),
      .CAP    (CAP),
      .OUT_CAP(OUT_CAP),
      .NUM_OUT(NUM_OUT)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .gnt_valid_i(gnt_valid),
      .gnt_cls_i  (gnt_cls),
      .gnt_out_i  (gnt_out),
      .gnt_len_i  (gnt_len),
      .crd_i      (crd),
      .crd_out_i  (crd_out),
      .waiting_i  (waiting),
      .share_i    (share),
      .open_o     (open)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint unsigned rng_state;

  function automatic int urand(int n);
    rng_state = rng_state * 64'd6364136223846793005 + 64'd1442695040888963407;
    return int'((rng_state >> 33) % longint'(n));
  endfunction

  function automatic logic [CLASS_WEIGHT_W-1:0] draw_weight();
    case (urand(5))
      0: return 8'd0;
      1: return 8'd255;
      2: return CLASS_WEIGHT_W'(1 + urand(8));
      default: return CLASS_WEIGHT_W'(urand(256));
    endcase
  endfunction

  function automatic int counted(int c);
    return (weights[c] == '0) ? 1 : int'(weights[c]);
  endfunction

  // Share of class c beside the classes of present other than c
  function automatic int share_of(int c, logic [NUM_CLASSES-1:0] present);
    int sum = counted(c);
    int value;
    for (int k = 0; k < NUM_CLASSES; k++) if (k != c && present[k]) sum += counted(k);
    value = OUT_CAP * counted(c) / sum;
    if (value < 1) value = 1;
    if (value > CAP) value = CAP;
    return value;
  endfunction

  // Flits held behind the link per queue, counted at grant
  int held[NUM_CLASSES][NUM_OUT];
  // The last grants to each destination, for the report of a bound passed
  string history[NUM_OUT][$];
  bit port_failed;
  bit port_checked;
  int errors;
  int cyc;
  int busy;
  int since_write;
  int max_held;
  int max_port;
  int max_port_out;
  int max_port_cycle;
  int grants;
  logic [NUM_CLASSES-1:0][NUM_OUT-1:0] expect_open;
  bit expect_valid;
  string test_name;
  int seed;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cyc, text);
  endfunction

  function automatic int port_held(int o);
    int sum = 0;
    for (int c = 0; c < NUM_CLASSES; c++) sum += held[c][o];
    return sum;
  endfunction

  // The flags for the next cycle, from the counts with every grant up to the
  // last cycle and every credit up to this one
  function automatic void predict(int last_cls, int last_out, int last_flits, bit last_valid);
    for (int o = 0; o < NUM_OUT; o++) begin
      logic [NUM_CLASSES-1:0] present;
      int port = port_held(o);
      if (last_valid && last_out == o) port -= last_flits;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int count = held[c][o] - ((last_valid && last_out == o && last_cls == c) ? last_flits : 0);
        present[c] = count != 0 || waiting[c][o];
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int count = held[c][o] - ((last_valid && last_out == o && last_cls == c) ? last_flits : 0);
        expect_open[c][o] = count < share_of(c, present) && port < OUT_CAP;
      end
    end
  endfunction

  initial begin
    int last_cls, last_out, last_flits;
    bit last_valid;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cap_share";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    errors = 0;
    busy = 0;
    grants = 0;
    max_held = 0;
    max_port = 0;
    max_port_out = 0;
    max_port_cycle = 0;
    port_failed = 1'b0;
    port_checked = test_name.len() >= 5 && test_name.substr(test_name.len() - 5, test_name.len() - 1) == "bound";
    since_write = 100;
    expect_valid = 1'b0;
    last_valid = 1'b0;
    last_cls = 0;
    last_out = 0;
    last_flits = 0;
    weights = CSR_CTRL_RESET.class_weight;
    for (int c = 0; c < NUM_CLASSES; c++) for (int o = 0; o < NUM_OUT; o++) held[c][o] = 0;
    gnt_valid = 1'b0;
    gnt_cls = CLS_REQ;
    gnt_out = '0;
    gnt_len = '0;
    crd = '0;
    crd_out = '0;
    waiting = '0;
    $display("%s: seed %0d, DEPTH %0d, CAP %0d, OUT_CAP %0d, %0d destinations", test_name, seed, DEPTH,
             CAP, OUT_CAP, NUM_OUT);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (cyc = 0; cyc < 100000 && errors < MAX_ERRORS; cyc++) begin
      @(negedge clk);

      // Flags of this cycle against the prediction of the last
      if (expect_valid && since_write > 40) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int o = 0; o < NUM_OUT; o++) begin
            if (open[c][o] !== expect_open[c][o]) begin
              fail($sformatf("open flag of class %0d for destination %0d is %b, expected %b (held %0d %0d %0d %0d, port %0d, waiting %b, weights %h)",
                             c, o, open[c][o], expect_open[c][o], held[0][o], held[1][o], held[2][o],
                             held[3][o], port_held(o), {waiting[3][o], waiting[2][o], waiting[1][o], waiting[0][o]},
                             weights));
            end
          end
        end
      end

      // Weights now and then; the shares take up to 34 cycles to follow
      if (urand(3000) == 0) begin
        weights[urand(NUM_CLASSES)] = draw_weight();
        if (urand(2) == 0) for (int k = 0; k < NUM_CLASSES; k++) weights[k] = draw_weight();
        since_write = 0;
      end

      // Classes waiting at the sender, in stretches
      if (urand(16) == 0) begin
        for (int c = 0; c < NUM_CLASSES; c++) for (int o = 0; o < NUM_OUT; o++) waiting[c][o] = urand(3) == 0;
      end

      // A freed flit, now and then, of a queue that holds one
      crd = '0;
      if (urand(3) == 0) begin
        automatic int c = urand(NUM_CLASSES);
        automatic int o = urand(NUM_OUT);
        for (int k = 0; k < NUM_CLASSES * NUM_OUT && !crd.valid; k++) begin
          automatic int q = (c * NUM_OUT + o + k) % (NUM_CLASSES * NUM_OUT);
          if (held[q/NUM_OUT][q%NUM_OUT] > 0) begin
            crd.valid = 1'b1;
            crd.cls = cls_e'(q / NUM_OUT);
            crd_out = OUT_W'(q % NUM_OUT);
            held[q/NUM_OUT][q%NUM_OUT]--;
          end
        end
      end

      // A grant wherever a flag is open, a longer message keeping the link
      // busy; data at full length when it follows a single flit
      gnt_valid = 1'b0;
      if (busy > 0) begin
        busy--;
      end else if (urand(8) != 0) begin
        automatic int o = urand(NUM_OUT) % (1 + urand(2) * (NUM_OUT - 1));
        automatic int c = urand(NUM_CLASSES);
        for (int k = 0; k < NUM_CLASSES && !gnt_valid; k++) begin
          automatic int cc = (c + k) % NUM_CLASSES;
          if (open[cc][o]) begin
            automatic int len = 0;
            if (cc == int'(CLS_DAT)) len = (last_valid && last_flits == 1) ? MAX_PAYLOAD_FLITS : urand(MAX_PAYLOAD_FLITS + 1);
            gnt_valid = 1'b1;
            gnt_cls = cls_e'(cc);
            gnt_out = OUT_W'(o);
            gnt_len = LEN_W'(len);
            held[cc][o] += len + 1;
            busy = len;
            grants++;
            history[o].push_back($sformatf("cycle %0d: class %0d, %0d flits, destination then holds %0d",
                                           cyc, cc, len + 1, port_held(o)));
            if (history[o].size() > 4) void'(history[o].pop_front());
          end
        end
      end

      // Largest sizes
      for (int o = 0; o < NUM_OUT; o++) begin
        for (int c = 0; c < NUM_CLASSES; c++) if (held[c][o] > max_held) max_held = held[c][o];
        if (port_checked && port_held(o) > PORT_BOUND && !port_failed) begin
          port_failed = 1'b1;
          fail($sformatf("the queues of destination %0d hold %0d flits, above OUTPUT_CAP - 1 + %0d = %0d; its last grants:",
                         o, port_held(o), MAX_MSG_FLITS, PORT_BOUND));
          for (int k = 0; k < history[o].size(); k++) $display("  %s", history[o][k]);
        end
        if (port_held(o) > max_port) begin
          max_port = port_held(o);
          max_port_out = o;
          max_port_cycle = cyc;
        end
      end

      predict(int'(gnt_cls), int'(gnt_out), int'(gnt_len) + 1, gnt_valid);
      expect_valid = 1'b1;
      last_valid = gnt_valid;
      last_flits = int'(gnt_len) + 1;
      @(posedge clk);
      since_write++;
    end

    $display("%s: %0d cycles, %0d grants, largest queue %0d flits (bound %0d), largest port %0d flits at destination %0d in cycle %0d (bound %0d)",
             test_name, cyc, grants, max_held, QUEUE_BOUND, max_port, max_port_out, max_port_cycle,
             PORT_BOUND);
    if (max_held > QUEUE_BOUND) fail($sformatf("a queue held %0d flits, above QUEUE_CAP plus %0d", max_held, MAX_MSG_FLITS));
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
