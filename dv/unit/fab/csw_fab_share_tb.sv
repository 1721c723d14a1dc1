// Unit testbench of the class-share table of the queue caps
//
// Each share is worked out here by division, as the fabric document gives
// it (Queue caps): OUTPUT_CAP * w(c) / W rounded down, at least 1 and at most
// QUEUE_CAP, with W the weight of c and of the other classes of the set and
// a weight of 0 counting as 1. Weights are held for random stretches, from
// one cycle to a few hundred, and the whole table must hold the new shares
// from REFRESH_CYCLES cycles after a write on, and the old or the new share
// of each entry before that.

module csw_fab_share_tb
  import csw_pkg::*;
#(
    parameter int unsigned CAP = 12,
    parameter int unsigned OUT_CAP = 20
);

  localparam int NUM_SETS = 2 ** (NUM_CLASSES - 1);
  localparam int SHARE_W = $clog2(CAP + 1);
  // A weight write reaches every share within this many cycles
  localparam int REFRESH_CYCLES = 34;
  localparam int MAX_ERRORS = 20;

  logic clk;
  logic rst_n;
  class_weight_t weights;
  logic [NUM_CLASSES-1:0][NUM_SETS-1:0][SHARE_W-1:0] share;

  csw_fab_share #(
      .CAP    (CAP),
      .OUT_CAP(OUT_CAP)
  ) dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .weight_i(weights),
      .share_o (share)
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

  function automatic int expected(class_weight_t w, int c, int s);
    int own = (w[c] == '0) ? 1 : int'(w[c]);
    int sum = own;
    int bit_index = 0;
    int value;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (k == c) continue;
      if (s[bit_index]) sum += (w[k] == '0) ? 1 : int'(w[k]);
      bit_index++;
    end
    value = OUT_CAP * own / sum;
    if (value < 1) value = 1;
    if (value > CAP) value = CAP;
    return value;
  endfunction

  int errors;
  int cyc;
  int since_write;
  int writes;
  // A write came before the one ahead of it had settled, so an entry can
  // hold any of several older shares until this one settles
  bit mixed;
  class_weight_t old_weights;
  string test_name;
  int seed;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cyc, text);
  endfunction

  function automatic void check_table();
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int s = 0; s < NUM_SETS; s++) begin
        int now = expected(weights, c, s);
        int earlier = expected(old_weights, c, s);
        int seen = int'(share[c][s]);
        if (since_write >= REFRESH_CYCLES && seen != now) begin
          fail($sformatf("%0d cycles after weights %h, share of class %0d with set %0d is %0d, expected %0d",
                         since_write, weights, c, s, seen, now));
        end else if (!mixed && seen != now && seen != earlier) begin
          fail($sformatf("%0d cycles after weights %h (before %h), share of class %0d with set %0d is %0d, expected %0d or %0d",
                         since_write, weights, old_weights, c, s, seen, now, earlier));
        end
      end
    end
  endfunction

  initial begin
    int hold;
    if (!$value$plusargs("test=%s", test_name)) test_name = "share_table";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    errors = 0;
    writes = 0;
    weights = CSR_CTRL_RESET.class_weight;
    old_weights = weights;
    mixed = 1'b0;
    since_write = REFRESH_CYCLES;
    $display("%s: seed %0d, CAP %0d, OUT_CAP %0d", test_name, seed, CAP, OUT_CAP);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    hold = 0;
    for (cyc = 0; cyc < 100000 && errors < MAX_ERRORS; cyc++) begin
      @(negedge clk);
      check_table();
      if (hold == 0) begin
        // Mostly long stretches, which the whole-table check needs, and now
        // and then a write before the last has settled
        hold = (urand(4) == 0) ? 1 + urand(REFRESH_CYCLES) : REFRESH_CYCLES + urand(200);
        mixed = since_write < REFRESH_CYCLES;
        old_weights = weights;
        weights[urand(NUM_CLASSES)] = draw_weight();
        if (urand(2) == 0) for (int k = 0; k < NUM_CLASSES; k++) weights[k] = draw_weight();
        since_write = 0;
        writes++;
      end else begin
        hold--;
      end
      @(posedge clk);
      since_write++;
    end

    $display("%s: %0d cycles, %0d weight writes", test_name, cyc, writes);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s with %0d errors", test_name, errors);
    $finish;
  end

endmodule
