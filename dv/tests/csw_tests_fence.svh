// Cycle-by-cycle check of the fence's empty bit against the flits seen at the elements

// Cycles of every flit that entered each fabric element input, keyed by
// element path and input
class csw_fab_flits;
  static longint cycles[string][$];
  static bit     armed;

  // Counted once the test arms it, because the random start state can show
  // valid flits before reset
  static function void seen(string element, int input_index, longint cycle);
    if (!armed) return;
    cycles[$sformatf("%s#%0d", element, input_index)].push_back(cycle);
  endfunction

  // Flits that entered the input up to and including cycle
  static function longint upto(string key, longint cycle);
    int low = 0;
    int high;
    if (!cycles.exists(key)) return 0;
    high = cycles[key].size();
    while (low < high) begin
      int mid = (low + high) / 2;
      if (cycles[key][mid] <= cycle) low = mid + 1;
      else high = mid;
    end
    return low;
  endfunction

  // First flit that entered the input at or after cycle, or -1
  static function longint first_from(string key, longint cycle);
    longint n = upto(key, cycle - 1);
    if (!cycles.exists(key) || n >= cycles[key].size()) return -1;
    return cycles[key][n];
  endfunction
endclass

class csw_tests_fence extends csw_tests_fab;

  // Rounds of the empty-bit test, and back-to-back reads after each write
  localparam int FENCE_ROUNDS = 48;
  localparam int FENCE_FIRST_READS = 24;

  // Element inputs that carry flits into each middle element, and the
  // output-element inputs that carry them out
  string middle_in[int][$];
  string middle_out[int][$];

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    super.new(e, clock, name, test_seed);
  endfunction

  // Which element is middle element m comes from the paths of tagged
  // headers: the last hop of a path is an output element, whose input
  // m * L + l comes from middle m on plane l, and the hop before it is
  // that middle element (fabric specification, the three stages).
  function bit map_middles();
    int    planes = 8 / middles;
    string seen_middle[int];
    foreach (csw_fab_paths::hops[tag]) begin
      int    n = csw_fab_paths::hops[tag].size();
      string mid_element;
      string out_element;
      int    mid_input;
      int    out_input;
      if (n < 2) continue;
      split_hop(csw_fab_paths::hops[tag][n-2], mid_element, mid_input);
      split_hop(csw_fab_paths::hops[tag][n-1], out_element, out_input);
      if (!seen_middle.exists(out_input / planes)) seen_middle[out_input/planes] = mid_element;
      else if (seen_middle[out_input/planes] != mid_element) begin
        csw_log::error($sformatf("middle %0d seen as both %s and %s", out_input / planes,
                                 seen_middle[out_input/planes], mid_element));
        return 1'b0;
      end
      for (int i = 0; i < 8; i++) begin
        string key = $sformatf("%s#%0d", out_element, i);
        bit    known = 1'b0;
        if (middle_out.exists(i / planes)) begin
          for (int k = 0; k < middle_out[i/planes].size(); k++) begin
            if (middle_out[i/planes][k] == key) known = 1'b1;
          end
        end
        if (!known) middle_out[i/planes].push_back(key);
      end
    end
    for (int m = 0; m < middles; m++) begin
      if (!seen_middle.exists(m)) begin
        csw_log::error($sformatf("no tagged header crossed middle %0d", m));
        return 1'b0;
      end
      for (int i = 0; i < 8; i++) middle_in[m].push_back($sformatf("%s#%0d", seen_middle[m], i));
    end
    for (int m = 0; m < middles; m++) begin
      if (!middle_out.exists(m) || middle_out[m].size() != middles * planes) begin
        csw_log::error($sformatf("middle %0d feeds %0d output-element inputs seen, expected %0d", m,
                                 middle_out.exists(m) ? middle_out[m].size() : 0, middles * planes));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // "<monitor path>.<input>" into the element path and the input
  function void split_hop(string hop, output string element, output int input_index);
    int dots[$];
    for (int i = 0; i < hop.len(); i++) if (hop[i] == ".") dots.push_back(i);
    input_index = hop.substr(dots[dots.size()-1] + 1, hop.len() - 1).atoi();
    element = hop.substr(0, dots[dots.size()-2] - 1);
  endfunction

  function longint flits_in(int m, longint cycle);
    longint n = 0;
    for (int k = 0; k < middle_in[m].size(); k++) n += csw_fab_flits::upto(middle_in[m][k], cycle);
    return n;
  endfunction

  function longint flits_out(int m, longint cycle);
    longint n = 0;
    for (int k = 0; k < middle_out[m].size(); k++) n += csw_fab_flits::upto(middle_out[m][k], cycle);
    return n;
  endfunction

  // First flit into middle m at or after cycle, or -1
  function longint first_in_from(int m, longint cycle);
    longint first = -1;
    for (int k = 0; k < middle_in[m].size(); k++) begin
      longint c = csw_fab_flits::first_from(middle_in[m][k], cycle);
      if (c >= 0 && (first < 0 || c < first)) first = c;
    end
    return first;
  endfunction

  // Rounds that reached each case
  int f3_rounds;
  int late_rounds;
  int inside_rounds;
  int first_set;

  // A middle element is fenced while traffic runs, and every read of the
  // empty bits from the first one whose setup cycle follows the write is
  // checked against the flits seen entering and leaving the element. The
  // read returns the bit as registered in its setup cycle (A - 1 for an
  // access in cycle A). A set bit means that no flit was inside at A - 1
  // and that none enters from A - 1 on. A flit counts as left once it is on
  // an output element's input, which allows one cycle for a link register
  // that the specification does not rule out. Each round also checks the
  // bound while sinks keep up and that the bit stays set while fenced.
  task test_fab_fence_cycle();
    int rates[4] = '{2, 3, 5, 30};
    if (!fabric_present()) return;
    plan_identity_routes();
    start_switch(1'b0);
    csw_fab_flits::armed = 1'b1;
    set_sinks(0, 0);
    set_stalls(0, 1);
    for (int d = 0; d < cfg.num_ports; d++) env.gen_dst_ids.push_back(d);
    env.gen_ordered_pct = 30;
    env.gen_domains = 4;
    env.gen_poison_pct = 0;
    env.gen_rate = 20;
    env.gen_on = 1'b1;
    wait_cycles(600);
    if (!map_middles()) begin
      env.gen_on = 1'b0;
      return;
    end

    // Random traffic at several rates
    for (int round = 0; round < FENCE_ROUNDS; round++) begin
      env.gen_rate = rates[(round / middles) % 4];
      wait_cycles(env.rng.range(40, 120));
      fence_round(round, round % middles, (round / middles) % 2, -1);
    end

    // An idle switch and a burst of single-flit requests from the ports of
    // the first input element, sent a few cycles after the fence write was
    // queued, so that some of them are granted in the first fence cycle
    env.gen_on = 1'b0;
    for (int offset = 0; offset < 8; offset++) begin
      for (int m = 0; m < middles; m++) begin
        drain();
        fence_round(FENCE_ROUNDS + offset * middles + m, m, 1'b0, offset);
      end
    end

    $display("FENCE cycle: %0d rounds, %0d fenced with flits inside, %0d with a flit entering after cycle w + 1, %0d read empty before the write with the next flit entering in w + 3 or later, %0d read set in w + 2 or w + 3",
             FENCE_ROUNDS + 8 * middles, inside_rounds, late_rounds, f3_rounds, first_set);
    if (inside_rounds == 0) csw_log::error("no round fenced an element with flits inside");
    if (late_rounds == 0) csw_log::error("no round had a flit enter the element after the first fence cycle");
    if (f3_rounds == 0) csw_log::error("no round fenced an element that read empty while a flit was on its way");
    end_checks();
  endtask

  // One fence of middle m and its reads; burst_at, where not negative, is
  // the cycle after queueing the write at which the request burst is sent
  task fence_round(int round, int m, bit odd, int burst_at);
    csw_apb_req prior;
    csw_apb_req write;
    csw_apb_req reads[$];
    longint     w;
    longint     from;
    longint     deadline;
    longint     done_at;
    longint     first_late;
    bit         set_seen = 1'b0;

    // A read, the write and the reads after it go out together, so that
    // the first read's setup cycle is w + 1 (or w + 2 in odd rounds)
    prior = env.apb.push(1'b0, reg_fence_empty, '0);
    write = env.apb.push(1'b1, reg_fence, 32'h1 << m);
    for (int k = 0; k < FENCE_FIRST_READS; k++) begin
      csw_apb_req r = env.apb.push(1'b0, reg_fence_empty, '0);
      if (k == 0 && odd) r.start_at = env.cycle + 6;
      reads.push_back(r);
    end
    if (burst_at >= 0) begin
      wait_cycles(burst_at);
      for (int p = 0; p < 8; p++) env.port[p].send(plain_msg(OP_RD_CUR, 8 + p));
    end
    while (!write.done) @(posedge vif.clk);
    w = write.done_cycle;
    while (!reads[$].done) @(posedge vif.clk);

    // Poll to the bound while sinks keep up, then a few spaced reads
    wait_sent_before(w + 1, done_at);
    deadline = w + 1 + empty_bound;
    if (done_at + EMPTY_AFTER_DRAIN > deadline) deadline = done_at + EMPTY_AFTER_DRAIN;
    do begin
      csw_apb_req r = env.apb.push(1'b0, reg_fence_empty, '0);
      while (!r.done) @(posedge vif.clk);
      reads.push_back(r);
    end while (!r_set(reads[$], m) && reads[$].done_cycle <= deadline && !env.hung);
    if (!r_set(reads[$], m)) begin
      csw_log::error($sformatf("round %0d: middle %0d fenced in cycle %0d not empty by cycle %0d", round, m,
                               w, reads[$].done_cycle));
    end
    for (int k = 0; k < 4; k++) begin
      csw_apb_req r;
      wait_cycles(env.rng.range(1, 30));
      r = env.apb.push(1'b0, reg_fence_empty, '0);
      while (!r.done) @(posedge vif.clk);
      reads.push_back(r);
    end
    set_fence(32'h0, from);

    // Every read against the flits seen
    foreach (reads[k]) begin
      longint a = reads[k].done_cycle;
      longint held;
      longint entry;
      if (reads[k].slverr) csw_log::error("read of the empty bits answered with an error");
      if (a < w + 2) continue;
      if (!r_set(reads[k], m)) begin
        if (set_seen) begin
          csw_log::error($sformatf("round %0d: empty bit of fenced middle %0d cleared again in cycle %0d", round, m,
                                   a));
        end
        continue;
      end
      if (!set_seen && a <= w + 3) first_set++;
      set_seen = 1'b1;
      held = flits_in(m, a - 1) - flits_out(m, a - 1);
      entry = first_in_from(m, a - 1);
      if (held != 0) begin
        csw_log::error($sformatf("round %0d: fence written in cycle %0d, empty bit of middle %0d read set in cycle %0d while %0d flits were inside in cycle %0d",
                                 round, w, m, a, held, a - 1));
      end
      if (entry >= 0 && entry < from) begin
        csw_log::error($sformatf("round %0d: fence written in cycle %0d, empty bit of middle %0d read set in cycle %0d, then a flit entered it in cycle %0d",
                                 round, w, m, a, entry));
      end
    end

    // What the round reached. The design review's case is an element that
    // reads empty just before the write and gets a flit granted in the
    // first fence cycle, which enters it in w + 3.
    first_late = first_in_from(m, w + 2);
    if (first_late >= 0 && first_late < from) late_rounds++;
    if (r_set(prior, m)) begin
      first_late = first_in_from(m, prior.done_cycle - 1);
      if (first_late >= w + 3 && first_late < from) f3_rounds++;
    end
    if (flits_in(m, w) != flits_out(m, w)) inside_rounds++;
  endtask

  function bit r_set(csw_apb_req r, int m);
    return r.rdata[m] === 1'b1;
  endfunction

  task run_test(string name);
    case (name)
      "fab_fence_cycle": test_fab_fence_cycle();
      default:           super.run_test(name);
    endcase
  endtask
endclass
