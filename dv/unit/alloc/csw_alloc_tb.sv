// Unit testbench of csw_alloc with its own reference model
//
// With GNT_REG the model follows the allocator's grant of the cycle inside
// it, and the grant port must give it a cycle later. The queues then pop a
// granted head only when that registered grant arrives, so the head is still
// offered in the cycle after its grant, where the allocator must take the
// second message that the queue offers beside it.

module csw_alloc_tb
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter bit GNT_REG = 1'b0
);

  localparam int N = NUM_PORTS;
  localparam int NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int NUM_LEVELS = 1 + NUM_CLASSES;
  localparam int MAX_CYCLES = 200000;
  localparam int DRAIN_LIMIT = 20000;

  class amsg_c;
    int id;
    int len;
    bit ordered;
    int vc;
    int since;
  endclass

  // DUT connections
  logic clk;
  logic rst_n;
  alloc_req_t req[N][NUM_CLASSES][N];
  alloc_gnt_t gnt[N];
  alloc_gnt_t gnt_port[N];
  logic gnt_voq[N][NUM_CLASSES][N];
  buf_crd_t buf_crd[N];
  class_weight_t weights;

  csw_alloc #(
      .NUM_IN(N),
      .NUM_OUT(N),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .GNT_REG(GNT_REG)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .req_i(req),
      .gnt_o(gnt_port),
      .gnt_voq_o(gnt_voq),
      .buf_crd_i(buf_crd),
      .class_weight_i(weights)
  );

  // The one-hot queue beside each grant port names the granted queue
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < N; i++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          for (int o = 0; o < N; o++) begin
            if (gnt_voq[i][c][o] !== (gnt_port[i].valid && gnt_port[i].cls == cls_e'(c) &&
                                      gnt_port[i].port == PORT_W'(o))) begin
              $error("input %0d: one-hot queue (%0d, %0d) disagrees with the grant port", i, c, o);
            end
          end
        end
      end
    end
  end

  // The grant of this cycle, inside the allocator
  always_comb begin
    for (int i = 0; i < N; i++) gnt[i] = dut.gnt[i];
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs, per mille unless noted
  string test_name;
  string test_kind;
  int seed;
  int p_new;
  int p_ordered;
  int p_long;
  int p_drain;
  int drain_phase;
  int age_cycles;
  int p_aged_random;
  int traffic_cycles;
  int hot_outputs;
  string directed;
  bit trace;

  // Random source
  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[31:0] ^ rng_state[63:32];
  endfunction

  function automatic int urand(int n);
    if (n <= 0) return 0;
    return int'(rnd32() % n);
  endfunction

  function automatic bit chance(int per_mille);
    return urand(1000) < per_mille;
  endfunction

  // Checking and reporting
  int cyc;
  int errors;
  // Errors printed before the test stops, 20 unless +max_errors= says
  int max_errors;
  int grant_count;
  int msg_count;
  int cover_count[string];
  int max_wait;

  task automatic fail(string text);
    errors++;
    if (errors <= max_errors) $display("ERROR %s cycle %0d: %s", test_name, cyc, text);
    if (errors == max_errors) begin
      $display("ERROR %s: error limit reached", test_name);
      finish_test();
    end
  endtask

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  string required_covers[$];

  task automatic finish_test();
    foreach (required_covers[i]) begin
      if (!cover_count.exists(required_covers[i])) begin
        errors++;
        $display("ERROR %s: cover point %s not reached", test_name, required_covers[i]);
      end
    end
    foreach (cover_count[name]) $display("cover %s %0d", name, cover_count[name]);
    $display("%s: %0d grants, longest wait of a pair %0d cycles, %0d cycles, %0d errors", test_name,
             grant_count, max_wait, cyc, errors);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $fflush();
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  endtask

  // Class helpers: every class has a level of its own below the aged level
  function automatic int class_level(int cls);
    return 1 + cls;
  endfunction

  // Deficit round robin of each output over the classes, in flits, with the
  // class weights (0 counting as 1). A grant may overdraw its class, down to
  // a debt of MAX_MSG_FLITS - 1, and the debt is carried into the next round.
  // A round starts when no class has deficit, and before a plain grant of a
  // class that has no deficit. Classes with deficit go first, then the order
  // runs from the turn, which stays with the last class granted at its class
  // level while it has deficit. A grant at the aged level is charged to its
  // class, starts a round before it only when no class has deficit, and
  // leaves the turn where it was. The order of a cycle is the one after the
  // grants up to two cycles before, with the grant of the cycle before taken
  // as a single flit of its class and level, and a round that it starts,
  // counted in.
  int drr_deficit[N][NUM_CLASSES];
  int drr_turn[N];
  bit order_deficit[N][NUM_CLASSES];
  int order_turn[N];
  // Order for the next cycle
  int next_order_turn[N];
  bit next_order_deficit[N][NUM_CLASSES];

  function automatic int weight_of(int cls);
    return (weights[cls] == 0) ? 1 : int'(weights[cls]);
  endfunction

  function automatic void drr_round(int o);
    for (int c = 0; c < NUM_CLASSES; c++)
      drr_deficit[o][c] = weight_of(c) + ((drr_deficit[o][c] < 0) ? drr_deficit[o][c] : 0);
  endfunction

  // The charge of one grant on a copy of the deficits and turn
  function automatic void drr_step(ref int deficit[NUM_CLASSES], ref int turn, input int cls,
                                   input int flits, input bit aged);
    bit any;
    bit early;
    any = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) if (deficit[c] > 0) any = 1'b1;
    early = aged ? !any : deficit[cls] <= 0;
    if (early) begin
      for (int c = 0; c < NUM_CLASSES; c++) deficit[c] = weight_of(c) + ((deficit[c] < 0) ? deficit[c] : 0);
    end
    deficit[cls] -= flits;
    if (deficit[cls] < -int'(MAX_MSG_FLITS - 1)) deficit[cls] = -int'(MAX_MSG_FLITS - 1);
    any = 1'b0;
    for (int c = 0; c < NUM_CLASSES; c++) if (deficit[c] > 0) any = 1'b1;
    if (!any) begin
      for (int c = 0; c < NUM_CLASSES; c++) deficit[c] = weight_of(c) + ((deficit[c] < 0) ? deficit[c] : 0);
    end
    if (!aged) turn = (deficit[cls] > 0) ? cls : (cls + 1) % NUM_CLASSES;
  endfunction

  // A grant: the order of the next cycle takes it as a single flit on the
  // deficits before it, which are those of the snapshot
  function automatic void drr_charge(int o, int cls, int flits, bit aged);
    int deficit[NUM_CLASSES];
    int turn;
    if (!aged && drr_deficit[o][cls] <= 0 && !order_deficit[o][cls]) cover_hit("round_before_grant");
    if (drr_deficit[o][cls] == 1 && flits == 1) cover_hit("last_flit_of_deficit");
    if (aged && drr_deficit[o][cls] <= 0) cover_hit("aged_grant_without_deficit");
    deficit = drr_deficit[o];
    turn = drr_turn[o];
    drr_step(deficit, turn, cls, 1, aged);
    next_order_turn[o] = turn;
    for (int c = 0; c < NUM_CLASSES; c++) next_order_deficit[o][c] = deficit[c] > 0;
    drr_step(drr_deficit[o], drr_turn[o], cls, flits, aged);
  endfunction


  function automatic void drr_snapshot();
    for (int o = 0; o < N; o++) begin
      next_order_turn[o] = drr_turn[o];
      for (int c = 0; c < NUM_CLASSES; c++) next_order_deficit[o][c] = drr_deficit[o][c] > 0;
    end
  endfunction

  function automatic void drr_advance();
    for (int o = 0; o < N; o++) begin
      order_turn[o] = next_order_turn[o];
      for (int c = 0; c < NUM_CLASSES; c++) order_deficit[o][c] = next_order_deficit[o][c];
    end
  endfunction

  function automatic int drr_rank(int o, int cls);
    return (order_deficit[o][cls] ? 0 : NUM_CLASSES) + (cls - order_turn[o] + NUM_CLASSES) % NUM_CLASSES;
  endfunction

  // The class of can that output o takes first, -1 for none
  function automatic int drr_first(int o, bit can[NUM_CLASSES]);
    int best = -1;
    for (int c = 0; c < NUM_CLASSES; c++)
      if (can[c] && (best < 0 || drr_rank(o, c) < drr_rank(o, best))) best = c;
    return best;
  endfunction

  function automatic int max_len(int cls);
    return (cls == CLS_DAT) ? MAX_MSG_FLITS : 1;
  endfunction

  // Stimulus: virtual output queues of every input
  amsg_c voq[N][NUM_CLASSES][N][$];
  int head_vis[N][NUM_CLASSES][N];
  bit aged_random[N][NUM_CLASSES][N];
  // Pairs with a valid request of any class in this cycle. No head is offered
  // without one, so the model passes over the other pairs.
  bit pair_offered[N][N];

  // Model state
  int in_free[N];
  int out_free[N];
  int out_ptr[N][NUM_LEVELS];
  int in_ptr_aged[N];
  int in_ptr_all[N];
  bit ret_valid[N];
  int ret_vc[N];
  int req_wait[N];
  int req_wait_out[N];
  int req_wait_lev[N];
  int pair_bound;
  int only_class;
  int ded[N][NUM_VCS];
  int shared_free[N];
  int sh_cnt[N][NUM_VCS];
  bit room[N][NUM_VCS];
  int wait_since[N][N];
  int wait_grants[N][N];
  int aged_last[N][N];
  int aged_run[N][N];
  int resv[N];
  int resv_next[N];
  bit out_reserved[N];
  int resv_ptr[N];
  // Registered grant: the head granted in the previous cycle of each input
  // (class, output; -1 none), the grants the port must show in this cycle,
  // and the last cycle in which each input and output had a message
  int pend_c[N];
  int pend_o[N];
  alloc_gnt_t gnt_last[N];
  int in_act[N];
  int out_act[N];

  // Egress stand-in: flits in each output buffer per VC, with arrival cycles
  int ebuf_at[N][NUM_VCS][$];
  int ebuf_total[N];
  bit drain_stall;
  int drain_count;

  function automatic int reserve(int v);
    return max_len(v / VCS_PER_CLASS);
  endfunction

  function automatic void reset_model();
    int total;
    total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += reserve(v);
    for (int o = 0; o < N; o++) begin
      in_free[o] = 0;
      out_free[o] = 0;
      for (int l = 0; l < NUM_LEVELS; l++) out_ptr[o][l] = 0;
      in_ptr_aged[o] = 0;
      in_ptr_all[o] = 0;
      resv[o] = -1;
      resv_ptr[o] = 0;
      pend_c[o] = -1;
      pend_o[o] = -1;
      gnt_last[o] = '0;
      in_act[o] = -10;
      out_act[o] = -10;
      ret_valid[o] = 1'b0;
      req_wait[o] = 0;
      req_wait_out[o] = -1;
      shared_free[o] = EBUF_DEPTH - total;
      for (int v = 0; v < NUM_VCS; v++) begin
        ded[o][v] = reserve(v);
        sh_cnt[o][v] = 0;
        room[o][v] = 1'b1;
        ebuf_at[o][v].delete();
      end
      ebuf_total[o] = 0;
      drr_turn[o] = 0;
      order_turn[o] = 0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        drr_deficit[o][c] = 0;
        order_deficit[o][c] = 1'b0;
      end
      for (int i = 0; i < N; i++) begin
        wait_since[i][o] = -1;
        wait_grants[i][o] = 0;
        aged_last[i][o] = 0;
        aged_run[i][o] = 0;
        pair_offered[i][o] = 1'b0;
      end
    end
    mark_reserved();
  endfunction

  // Requests leave the last 16 shared flits to the other classes
  localparam int REQ_KEEP = 16;

  function automatic void update_room();
    int usable;
    for (int o = 0; o < N; o++)
      for (int v = 0; v < NUM_VCS; v++) begin
        usable = shared_free[o];
        if (v / VCS_PER_CLASS == CLS_REQ) usable = (usable > REQ_KEEP) ? usable - REQ_KEEP : 0;
        room[o][v] = (ded[o][v] + usable >= max_len(v / VCS_PER_CLASS));
      end
  endfunction

  // Output VC a request would take, or -1 without room
  function automatic int pick_vc(int o, int c, alloc_req_t r);
    if (r.ordered) begin
      if (int'(r.vc) < VCS_PER_CLASS && room[o][c*VCS_PER_CLASS+int'(r.vc)]) return int'(r.vc);
      return -1;
    end
    for (int vc = 0; vc < VCS_PER_CLASS; vc++) if (room[o][c*VCS_PER_CLASS+vc]) return vc;
    return -1;
  endfunction

  // Reservations: an input that holds one takes only its reserved output,
  // and an output that some input holds takes only its reserving inputs
  function automatic bit held(int i, int o);
    return (resv[i] >= 0 || out_reserved[o]) && resv[i] != o;
  endfunction

  function automatic void mark_reserved();
    for (int o = 0; o < N; o++) out_reserved[o] = 1'b0;
    for (int j = 0; j < N; j++) if (resv[j] >= 0) out_reserved[resv[j]] = 1'b1;
  endfunction

  // The head as the allocator takes it. A head granted in the previous cycle
  // is still offered with a registered grant, and the queue's second message,
  // not yet aged, stands in for it.
  function automatic alloc_req_t head_of(int i, int c, int o);
    alloc_req_t r;
    r = req[i][c][o];
    if (GNT_REG && pend_c[i] == c && pend_o[i] == o) begin
      r.valid = req[i][c][o].next_valid;
      r.aged = 1'b0;
      r.ordered = req[i][c][o].next_ordered;
      r.vc = req[i][c][o].next_vc;
      r.len = req[i][c][o].next_len;
    end
    return r;
  endfunction

  function automatic bit offered(int i, int c, int o);
    return head_of(i, c, o).valid;
  endfunction

  function automatic bit eligible(int i, int c, int o);
    alloc_req_t r;
    r = head_of(i, c, o);
    return r.valid && cyc >= in_free[i] && cyc >= out_free[o] && !held(i, o) && pick_vc(o, c, r) >= 0;
  endfunction

  function automatic bit has_aged_head(int i, int o);
    for (int c = 0; c < NUM_CLASSES; c++) if (offered(i, c, o) && head_of(i, c, o).aged) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit has_aged_room(int i, int o);
    for (int c = 0; c < NUM_CLASSES; c++)
      if (offered(i, c, o) && head_of(i, c, o).aged && pick_vc(o, c, head_of(i, c, o)) >= 0) return 1'b1;
    return 1'b0;
  endfunction

  // Next reservations from this cycle's state and grants. An input without
  // one picks its first waiting aged pair from its pointer, moves the pointer
  // past it, and reserves it unless it is granted now. Room counts as present
  // while the output is busy.
  function automatic void model_reservations();
    bit waiting[N];
    bit granted;
    bit busy;
    int o;
    for (int i = 0; i < N; i++) begin
      if (resv[i] < 0) begin
        for (o = 0; o < N; o++)
          waiting[o] = pair_offered[i][o] && has_aged_head(i, o) &&
                       (has_aged_room(i, o) || cyc < out_free[o]);
        o = rr_pick(waiting, resv_ptr[i]);
        resv_next[i] = -1;
        if (o >= 0) begin
          resv_ptr[i] = (o + 1) % N;
          granted = gnt[i].valid && int'(gnt[i].port) == o;
          if (!granted) resv_next[i] = o;
        end
      end else begin
        o = resv[i];
        granted = gnt[i].valid && int'(gnt[i].port) == o;
        busy = cyc < in_free[i] || cyc < out_free[o];
        resv_next[i] = (has_aged_head(i, o) && !granted && (busy || has_aged_room(i, o))) ? o : -1;
      end
    end
  endfunction

  function automatic void apply_reservations();
    for (int i = 0; i < N; i++) begin
      if (resv_next[i] >= 0 && resv[i] < 0) cover_hit("reservation");
      resv[i] = resv_next[i];
    end
    mark_reserved();
  endfunction

  function automatic int req_level(int i, int c, int o);
    return head_of(i, c, o).aged ? 0 : class_level(c);
  endfunction

  // Round robin from a pointer over a mask
  function automatic int rr_pick(bit mask[N], int ptr);
    for (int k = 0; k < N; k++) begin
      if (mask[(ptr+k)%N]) return (ptr + k) % N;
    end
    return -1;
  endfunction

  // Aged class a pair offers: the first one after the class of the pair's
  // last aged grant, wrapping round
  function automatic int aged_pick(bit can[NUM_CLASSES], int last);
    for (int k = 1; k <= NUM_CLASSES; k++) begin
      if (can[(last+k)%NUM_CLASSES]) return (last + k) % NUM_CLASSES;
    end
    return -1;
  endfunction

  // Model of one cycle: pair class and level, request stage, grant stage
  int pcls[N][N];
  int plev[N][N];
  int req_out[N];
  bit req_aged_ptr[N];
  int exp_port[N];
  int exp_cls[N];
  int exp_vc[N];

  function automatic void model_grants();
    bit mask[N];
    int best_aged;
    int best_any;
    int level;
    int i;
    for (i = 0; i < N; i++) begin
      bit any_aged;
      any_aged = 1'b0;
      for (int o = 0; o < N; o++) begin
        bit can[NUM_CLASSES];
        bit can_aged[NUM_CLASSES];
        if (!pair_offered[i][o]) begin
          pcls[i][o] = -1;
          plev[i][o] = NUM_LEVELS;
          continue;
        end
        for (int c = 0; c < NUM_CLASSES; c++) begin
          can[c] = eligible(i, c, o);
          can_aged[c] = can[c] && head_of(i, c, o).aged;
        end
        best_aged = aged_pick(can_aged, aged_last[i][o]);
        best_any = drr_first(o, can);
        if (best_aged >= 0) begin
          pcls[i][o] = best_aged;
          plev[i][o] = 0;
          any_aged = 1'b1;
        end else if (best_any >= 0) begin
          pcls[i][o] = best_any;
          plev[i][o] = class_level(best_any);
        end else begin
          pcls[i][o] = -1;
          plev[i][o] = NUM_LEVELS;
        end
      end
      for (int o = 0; o < N; o++) mask[o] = any_aged ? (plev[i][o] == 0) : (plev[i][o] < NUM_LEVELS);
      req_aged_ptr[i] = any_aged;
      req_out[i] = rr_pick(mask, any_aged ? in_ptr_aged[i] : in_ptr_all[i]);
    end

    for (i = 0; i < N; i++) exp_port[i] = -1;
    for (int o = 0; o < N; o++) begin
      begin
        bit at_level[NUM_CLASSES];
        level = NUM_LEVELS;
        for (int c = 0; c < NUM_CLASSES; c++) at_level[c] = 1'b0;
        for (i = 0; i < N; i++) begin
          if (req_out[i] != o || plev[i][o] >= NUM_LEVELS) continue;
          if (plev[i][o] == 0) level = 0;
          else at_level[plev[i][o]-1] = 1'b1;
        end
        if (level != 0 && drr_first(o, at_level) >= 0) level = class_level(drr_first(o, at_level));
      end
      if (level == NUM_LEVELS) continue;
      for (i = 0; i < N; i++) mask[i] = (req_out[i] == o) && (plev[i][o] == level);
      i = rr_pick(mask, out_ptr[o][level]);
      exp_port[i] = o;
      exp_cls[i] = pcls[i][o];
      exp_vc[i] = pick_vc(o, exp_cls[i], head_of(i, exp_cls[i], o));
    end
  endfunction

  function automatic string show_grant(alloc_gnt_t g);
    if (!g.valid) return "no grant";
    return $sformatf("grant of output %0d class %0d vc %0d", g.port, g.cls, g.vc);
  endfunction

  // Grants of the DUT: legality, comparison with the model, state update
  task automatic check_grants();
    bit out_used[N];
    int o;
    int c;
    int v;
    int len;
    int level;
    alloc_req_t r;
    alloc_gnt_t prev_gnt[N];
    alloc_gnt_t exp_gnt;
    int next_c[N];
    int next_o[N];
    for (int k = 0; k < N; k++) out_used[k] = 1'b0;
    model_grants();
    model_reservations();
    drr_snapshot();

    // the grant port: this cycle's grant, or with GNT_REG the last cycle's
    for (int i = 0; i < N; i++) begin
      exp_gnt = GNT_REG ? gnt_last[i] : gnt[i];
      if (gnt_port[i].valid != exp_gnt.valid || (exp_gnt.valid && gnt_port[i] != exp_gnt))
        fail($sformatf("input %0d: grant port shows %s fast %0d, expected %s", i,
                       show_grant(gnt_port[i]), gnt_port[i].fast,
                       show_grant(GNT_REG ? gnt_last[i] : gnt[i])));
      prev_gnt[i] = gnt_last[i];
      gnt_last[i] = gnt[i];
    end

    for (int i = 0; i < N; i++) begin
      next_c[i] = -1;
      next_o[i] = -1;
    end

    // an aged request that is refused keeps the aged pointer on its output
    for (int i = 0; i < N; i++) begin
      if (req_aged_ptr[i] && req_out[i] >= 0 && !gnt[i].valid) in_ptr_aged[i] = req_out[i];
    end

    for (int i = 0; i < N; i++) begin
      if (gnt[i].valid != (exp_port[i] >= 0) ||
          (gnt[i].valid && (int'(gnt[i].port) != exp_port[i] || int'(gnt[i].cls) != exp_cls[i] ||
                            int'(gnt[i].vc) != exp_vc[i]))) begin
        if (exp_port[i] >= 0)
          fail($sformatf("input %0d: expected grant of output %0d class %0d vc %0d, seen %s", i,
                         exp_port[i], exp_cls[i], exp_vc[i], show_grant(gnt[i])));
        else fail($sformatf("input %0d: expected no grant, seen %s", i, show_grant(gnt[i])));
      end
      if (!gnt[i].valid) continue;

      // legality, independent of the arbitration order
      o = int'(gnt[i].port);
      c = int'(gnt[i].cls);
      if (o >= N) begin
        fail($sformatf("input %0d granted output %0d that does not exist", i, o));
        continue;
      end
      r = head_of(i, c, o);
      if (!r.valid) begin
        fail($sformatf("input %0d granted (class %0d, output %0d) with no request", i, c, o));
        continue;
      end
      if (cyc < in_free[i]) fail($sformatf("input %0d granted while busy until %0d", i, in_free[i]));
      if (cyc < out_free[o]) fail($sformatf("output %0d granted while busy until %0d", o, out_free[o]));
      if (out_used[o]) fail($sformatf("output %0d granted to two inputs", o));
      out_used[o] = 1'b1;
      if (int'(gnt[i].vc) >= VCS_PER_CLASS) begin
        fail($sformatf("input %0d granted VC %0d that does not exist", i, gnt[i].vc));
        continue;
      end
      if (r.ordered && gnt[i].vc != r.vc)
        fail($sformatf("ordered request of input %0d granted VC %0d, not its VC %0d", i, gnt[i].vc, r.vc));
      v = c * VCS_PER_CLASS + int'(gnt[i].vc);
      if (!room[o][v]) fail($sformatf("output %0d VC %0d granted without room", o, v));
      // fast: neither the input nor the output had a message in the last
      // cycle
      if (gnt[i].fast != (GNT_REG && in_act[i] < cyc - 1 && out_act[o] < cyc - 1))
        fail($sformatf("input %0d: grant of output %0d fast %0d, input active to %0d, output to %0d",
                       i, o, gnt[i].fast, in_act[i], out_act[o]));
      if (gnt[i].fast) cover_hit("fast_grant");

      // state update from the grant that was made
      len = int'(r.len) + 1;
      level = plev[i][o];
      in_free[i] = cyc + len;
      out_free[o] = cyc + len;
      in_act[i] = cyc + len - 1;
      out_act[o] = cyc + len - 1;
      if (level < NUM_LEVELS) out_ptr[o][level] = (i + 1) % N;
      if (level == 0) in_ptr_aged[i] = (o + 1) % N;
      else in_ptr_all[i] = (o + 1) % N;
      if (level == 0) aged_last[i][o] = c;
      drr_charge(o, c, len, level == 0);
      for (int k = 0; k < len; k++) begin
        if (ded[o][v] > 0) ded[o][v]--;
        else begin
          shared_free[o]--;
          sh_cnt[o][v]++;
        end
        ebuf_at[o][v].push_back(cyc + 2 + k);
      end
      ebuf_total[o] += len;
      if (shared_free[o] < 0) fail($sformatf("output %0d shared buffer pool overdrawn", o));
      if (ebuf_total[o] > EBUF_DEPTH) fail($sformatf("egress buffer of output %0d overflows", o));
      if (ebuf_total[o] == EBUF_DEPTH) cover_hit("egress_buffer_full");
      if (level == 0) cover_hit("aged_grant");
      for (int j = 0; j < N; j++) begin
        if (j != i && req_out[j] == o && plev[j][o] != level && plev[j][o] < NUM_LEVELS)
          cover_hit(level == 0 ? "aged_beats_class" : "class_priority_at_output");
      end
      if (r.ordered) cover_hit("ordered_grant");
      if (len > 1) cover_hit("multi_flit_grant");
      grant_count++;

      // wait bookkeeping of the pair
      if (wait_since[i][o] >= 0 && cyc - wait_since[i][o] > max_wait) max_wait = cyc - wait_since[i][o];
      wait_since[i][o] = -1;
      for (int j = 0; j < N; j++) if (j != i && wait_since[j][o] >= 0) wait_grants[j][o]++;

      // the ingress offers its next head from the next cycle, or with a
      // registered grant pops this one in the next cycle
      if (GNT_REG) begin
        next_c[i] = c;
        next_o[i] = o;
        if (prev_gnt[i].valid) cover_hit("back_to_back_grant");
        if (pend_c[i] == c && pend_o[i] == o) cover_hit("second_granted");
      end else begin
        void'(voq[i][c][o].pop_front());
        head_vis[i][c][o] = cyc + 1;
      end
    end

    // heads granted in the last cycle leave now, and the next heads are
    // offered from the next cycle
    if (GNT_REG) begin
      for (int i = 0; i < N; i++) begin
        if (pend_c[i] >= 0) begin
          void'(voq[i][pend_c[i]][pend_o[i]].pop_front());
          head_vis[i][pend_c[i]][pend_o[i]] = cyc + 1;
        end
        pend_c[i] = next_c[i];
        pend_o[i] = next_o[i];
      end
    end
    drr_advance();
  endtask

  // Starvation: an input that keeps requesting one output waits at most
  // NUM_PORTS grants of it within its level, a pair that stays at the aged
  // level is granted within NUM_PORTS * NUM_PORTS cycles, and in the fair test
  // every pair with a waiting head is granted within NUM_PORTS * (NUM_PORTS +
  // 1) cycles.
  task automatic check_waits();
    int o;
    int winner_level[N];
    int winner[N];
    for (int i = 0; i < N; i++) begin
      for (o = 0; o < N; o++) begin
        if (plev[i][o] != 0 || (gnt[i].valid && int'(gnt[i].port) == o)) begin
          aged_run[i][o] = 0;
          continue;
        end
        aged_run[i][o]++;
        if (aged_run[i][o] == N * N) begin
          fail($sformatf("pair (input %0d, output %0d) stayed aged for %0d cycles without a grant", i,
                         o, N * N));
        end
      end
    end
    for (o = 0; o < N; o++) winner[o] = -1;
    for (int j = 0; j < N; j++) begin
      if (gnt[j].valid && int'(gnt[j].port) < N) begin
        winner[gnt[j].port] = j;
        winner_level[gnt[j].port] = plev[j][gnt[j].port];
      end
    end
    for (int i = 0; i < N; i++) begin
      o = req_out[i];
      if (o < 0 || gnt[i].valid) begin
        req_wait_out[i] = -1;
        continue;
      end
      if (o != req_wait_out[i] || plev[i][o] != req_wait_lev[i]) begin
        req_wait_out[i] = o;
        req_wait_lev[i] = plev[i][o];
        req_wait[i] = 0;
      end
      if (winner[o] >= 0 && winner[o] != i && winner_level[o] == plev[i][o]) req_wait[i]++;
      if (req_wait[i] > N) begin
        fail($sformatf("input %0d requested output %0d through %0d grants of it to others in its level",
                       i, o, req_wait[i]));
        req_wait_out[i] = -1;
      end
    end
    if (pair_bound == 0) return;
    for (int i = 0; i < N; i++) begin
      for (o = 0; o < N; o++) begin
        if (wait_since[i][o] >= 0 && cyc - wait_since[i][o] > pair_bound) begin
          fail($sformatf("pair (input %0d, output %0d) waited %0d cycles, more than %0d", i, o,
                         cyc - wait_since[i][o], pair_bound));
          wait_since[i][o] = -1;
        end
      end
    end
  endtask

  // Egress stand-in frees one flit per output per cycle at most
  function automatic void drain(ref buf_crd_t crd[N]);
    int cands[$];
    int v;
    for (int o = 0; o < N; o++) begin
      crd[o] = '0;
      if (drain_stall || !chance(p_drain)) continue;
      cands.delete();
      for (v = 0; v < NUM_VCS; v++)
        if (ebuf_at[o][v].size() != 0 && ebuf_at[o][v][0] <= cyc) cands.push_back(v);
      if (cands.size() == 0) continue;
      v = cands[urand(cands.size())];
      void'(ebuf_at[o][v].pop_front());
      ebuf_total[o]--;
      crd[o].valid = 1'b1;
      crd[o].cls = cls_e'(v / VCS_PER_CLASS);
      crd[o].vc = VC_W'(v % VCS_PER_CLASS);
    end
  endfunction

  // Credit returns count in the room flags from two cycles on
  function automatic void apply_returns();
    int v;
    for (int o = 0; o < N; o++) begin
      if (ret_valid[o]) begin
        v = ret_vc[o];
        if (sh_cnt[o][v] > 0) begin
          sh_cnt[o][v]--;
          shared_free[o]++;
        end else ded[o][v]++;
      end
      ret_valid[o] = buf_crd[o].valid;
      ret_vc[o] = int'(buf_crd[o].cls) * VCS_PER_CLASS + int'(buf_crd[o].vc);
    end
  endfunction

  // Directed stimulus: count aged or plain messages into one queue, offered
  // from cycle vis
  bit hidden[N][NUM_CLASSES][N];

  function automatic void push_msgs(int i, int c, int o, int count, int len, bit aged, int vis);
    amsg_c msg;
    for (int k = 0; k < count; k++) begin
      msg = new;
      msg.id = msg_count++;
      msg.len = len;
      msg.ordered = 1'b0;
      msg.vc = 0;
      voq[i][c][o].push_back(msg);
    end
    if (aged) aged_random[i][c][o] = 1'b1;
    head_vis[i][c][o] = vis;
  endfunction

  // Starvation at the aged level, from the trace that the proof found before
  // refused aged requests held their output. Input 0 holds an aged pair at
  // output 0, and its aged pair at output 2 is offered in every other cycle,
  // when output 0's pointer comes round to input 0. Inputs 1 and 2 keep aged
  // pairs at outputs 0 and 2, in turns that keep the output pointers in step.
  // Cycle 0 sets the input pointers.
  function automatic void directed_starve();
    if (cyc == 0) begin
      push_msgs(0, CLS_REQ, 0, 40, 0, 1'b1, 0);
      push_msgs(1, CLS_REQ, 2, 40, 0, 1'b1, 0);
      push_msgs(2, CLS_REQ, 1, 1, 0, 1'b1, 0);
    end
    if (cyc == 1) begin
      push_msgs(0, CLS_REQ, 2, 40, 0, 1'b1, 1);
      push_msgs(1, CLS_REQ, 0, 40, 0, 1'b1, 1);
      push_msgs(2, CLS_REQ, 0, 40, 0, 1'b1, 1);
      push_msgs(2, CLS_REQ, 2, 40, 0, 1'b1, 1);
    end
    hidden[0][CLS_REQ][2] = cyc >= 2 && cyc < traffic_cycles && cyc % 2 == 0;
  endfunction

  // Busy windows out of step. Inputs 1 and 2 keep output 0 busy with
  // 5-flit data, and input 0 streams 5-flit data to output 1 one cycle out of
  // phase, so input 0 is busy whenever output 0 is free and the other way
  // round. Without reservations an aged data head of input 0 for output 0
  // never becomes eligible, so neither the age override nor the aged pointer
  // reaches it.
  localparam int BusyTarget = 20;

  function automatic void directed_busy();
    if (cyc == 0) begin
      push_msgs(1, CLS_DAT, 0, 100, MAX_PAYLOAD_FLITS, 1'b1, 0);
      push_msgs(2, CLS_DAT, 0, 100, MAX_PAYLOAD_FLITS, 1'b1, 0);
    end
    if (cyc == 1) push_msgs(0, CLS_DAT, 1, 100, MAX_PAYLOAD_FLITS, 1'b1, 1);
    if (cyc == BusyTarget) push_msgs(0, CLS_DAT, 0, 1, MAX_PAYLOAD_FLITS, 1'b1, BusyTarget);
  endfunction

  // An aged head that has room whenever its output is free is granted within
  // NUM_PORTS * MAX_MSG_FLITS * (NUM_PORTS + 1) cycles (allocator.rst,
  // Waiting bounds)
  localparam int ReserveBound = N * MAX_MSG_FLITS * (N + 1);
  bit busy_target_done;

  task automatic check_busy();
    if (busy_target_done || cyc < BusyTarget) return;
    if (gnt[0].valid && gnt[0].port == '0) begin
      busy_target_done = 1'b1;
      cover_hit("busy_target_granted");
      if (cyc - BusyTarget > max_wait) max_wait = cyc - BusyTarget;
    end else if (cyc - BusyTarget >= ReserveBound) begin
      busy_target_done = 1'b1;
      fail($sformatf("aged head of pair (0, 0) waited %0d cycles, out of step with busy windows",
                     cyc - BusyTarget));
    end
  endtask

  // Data backlog and responses on the pair (input 0, output 0)
  function automatic void directed_turn();
    amsg_c msg;
    if (cyc == 0) push_msgs(0, CLS_DAT, 0, 40, MAX_PAYLOAD_FLITS, 1'b0, 0);
    if (cyc < traffic_cycles && cyc % 3 == 0 && voq[0][CLS_RSP][0].size() < 2) begin
      msg = new;
      msg.id = msg_count++;
      voq[0][CLS_RSP][0].push_back(msg);
      if (voq[0][CLS_RSP][0].size() == 1 && head_vis[0][CLS_RSP][0] < cyc + 1)
        head_vis[0][CLS_RSP][0] = cyc + 1;
    end
  endfunction

  // Response wait on the pair of the turn test: cycles since the response
  // head was offered, and data grants of the pair in that time
  int rsp_since;
  int rsp_data_grants;

  task automatic check_turn();
    bit rsp_offered;
    rsp_offered = offered(0, CLS_RSP, 0);
    if (rsp_offered && rsp_since < 0) begin
      rsp_since = cyc;
      rsp_data_grants = 0;
    end
    if (!gnt[0].valid || gnt[0].port != '0 || rsp_since < 0) return;
    if (gnt[0].cls == CLS_DAT) begin
      rsp_data_grants++;
      cover_hit("response_behind_data");
      if (rsp_data_grants > 1)
        fail($sformatf("response of pair (0, 0) passed over by %0d data messages", rsp_data_grants));
    end else if (gnt[0].cls == CLS_RSP) begin
      if (cyc - rsp_since > MAX_MSG_FLITS)
        fail($sformatf("response of pair (0, 0) waited %0d cycles, more than %0d", cyc - rsp_since,
                       MAX_MSG_FLITS));
      if (cyc - rsp_since > max_wait) max_wait = cyc - rsp_since;
      cover_hit("response_granted");
      rsp_since = -1;
    end
  endtask

  // Class shares at one output. Inputs 0 to 3 keep one class each waiting
  // for output 0 in every cycle: single-flit requests, snoops and responses,
  // and data of 2 to 5 flits. The egress stand-in frees a flit in every
  // cycle. Each set of weights has a phase of its own, in which the classes
  // wait from SHARE_GAP on, and the flits that output 0 takes are counted by
  // class from SHARE_SETTLE cycles after that, over SHARE_COUNT cycles or 100
  // times the largest weight if that is longer. Each class must get its
  // weight over the sum of the weights (0 counting as 1) within 2 percentage
  // points (interface specification, Egress arbitration). The queues are
  // held back at the start of a phase, and the weights change in the middle
  // of that gap, so that no grant is charged across the change. In
  // share_aged the heads turn aged after the reset AGE_LIMIT, so with heavy
  // weights a class waiting for the others' turns is granted at the aged
  // level between its own.
  localparam int SHARE_GAP = 10;
  localparam int SHARE_SETTLE = 300;
  localparam int SHARE_COUNT = 2000;
  localparam int SHARE_TOLERANCE = 20;
  localparam int AGE_CYCLES = int'(CSR_CTRL_RESET.age_limit) * TICK_CYCLES;
  class_weight_t share_weights[$];
  int share_count[$];
  int share_start[$];
  int share_flits[NUM_CLASSES];

  function automatic void add_share_phase(class_weight_t setting);
    int heaviest;
    int count;
    int start;
    heaviest = 0;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      if (int'(setting[c]) > heaviest) heaviest = int'(setting[c]);
    end
    count = (100 * heaviest > SHARE_COUNT) ? 100 * heaviest : SHARE_COUNT;
    start = 0;
    if (share_start.size() != 0) start = share_start[$] + SHARE_GAP + SHARE_SETTLE + share_count[$];
    share_weights.push_back(setting);
    share_count.push_back(count);
    share_start.push_back(start);
    traffic_cycles = start + SHARE_GAP + SHARE_SETTLE + count;
  endfunction

  // Phase of this cycle
  function automatic int share_phase();
    int phase = 0;
    foreach (share_start[p]) if (cyc >= share_start[p]) phase = p;
    return phase;
  endfunction

  function automatic void directed_share();
    amsg_c msg;
    int phase;
    int offset;
    phase = share_phase();
    offset = cyc - share_start[phase];
    for (int c = 0; c < NUM_CLASSES; c++) hidden[c][c][0] = cyc < traffic_cycles && offset < SHARE_GAP;
    if (cyc >= traffic_cycles) return;
    if (offset == SHARE_GAP / 2) weights = share_weights[phase];
    for (int c = 0; c < NUM_CLASSES; c++) begin
      while (voq[c][c][0].size() < 4) begin
        msg = new;
        msg.id = msg_count++;
        msg.len = (c == CLS_DAT) ? 1 + urand(MAX_PAYLOAD_FLITS) : 0;
        voq[c][c][0].push_back(msg);
      end
    end
  endfunction

  task automatic check_share();
    int phase;
    int count;
    int window_start;
    int window_end;
    int weight_sum;
    int total;
    int c;
    int len;
    int per_mille;
    int expected;
    if (cyc >= traffic_cycles) return;
    phase = share_phase();
    count = share_count[phase];
    window_start = share_start[phase] + SHARE_GAP + SHARE_SETTLE;
    window_end = window_start + count;
    if (cyc == share_start[phase]) for (c = 0; c < NUM_CLASSES; c++) share_flits[c] = 0;
    for (int i = 0; i < NUM_CLASSES; i++) begin
      if (!gnt[i].valid || gnt[i].port != '0) continue;
      c = int'(gnt[i].cls);
      len = int'(head_of(i, c, 0).len) + 1;
      for (int k = 0; k < len; k++)
        if (cyc + k >= window_start && cyc + k < window_end) share_flits[c]++;
    end
    if (cyc != window_end - 1) return;
    weight_sum = 0;
    total = 0;
    for (c = 0; c < NUM_CLASSES; c++) begin
      weight_sum += weight_of(c);
      total += share_flits[c];
    end
    $display("%s: weights %h, %0d flits in %0d cycles at output 0", test_name, weights, total,
             count);
    if (total != count)
      fail($sformatf("output 0 took %0d flits in %0d cycles while every class waited (weights %h)",
                     total, count, weights));
    if (total == 0) return;
    for (c = 0; c < NUM_CLASSES; c++) begin
      per_mille = (share_flits[c] * 2000 + total) / (2 * total);
      expected = (weight_of(c) * 2000 + weight_sum) / (2 * weight_sum);
      $display("%s: class %0d %0d.%0d%% of the flits, expected %0d.%0d%%", test_name, c,
               per_mille / 10, per_mille % 10, expected / 10, expected % 10);
      if (per_mille > expected + SHARE_TOLERANCE || per_mille < expected - SHARE_TOLERANCE)
        fail($sformatf("class %0d took %0d flits of %0d at output 0 with weights %h, not %0d.%0d%% within 2 points",
                       c, share_flits[c], total, weights, expected / 10, expected % 10));
    end
    cover_hit("share_phase_checked");
  endtask

  // Stimulus: new messages and the offered heads
  function automatic void gen_requests();
    amsg_c msg;
    int i;
    int c;
    int o;
    if (directed == "starve") directed_starve();
    if (directed == "turn") directed_turn();
    if (directed == "busy") directed_busy();
    if (directed == "share") directed_share();
    if (cyc < traffic_cycles && directed == "") begin
      for (int k = 0; k < N; k++) begin
        if (!chance(p_new)) continue;
        i = k;
        c = (only_class >= 0) ? only_class : urand(NUM_CLASSES);
        o = (hot_outputs != 0) ? urand(hot_outputs) : urand(N);
        if (voq[i][c][o].size() >= 4) continue;
        msg = new;
        msg.id = msg_count++;
        msg.len = (c == CLS_DAT) ? 1 + urand(4) : 0;
        if (c == CLS_DAT && chance(p_long)) msg.len = MAX_PAYLOAD_FLITS;
        msg.ordered = (c == CLS_REQ || c == CLS_DAT) && chance(p_ordered);
        msg.vc = msg.ordered ? urand(VCS_PER_CLASS) : urand(4);
        voq[i][c][o].push_back(msg);
        if (voq[i][c][o].size() == 1 && head_vis[i][c][o] < cyc + 1) head_vis[i][c][o] = cyc + 1;
      end
    end
    for (i = 0; i < N; i++) begin
      for (o = 0; o < N; o++) pair_offered[i][o] = 1'b0;
      for (c = 0; c < NUM_CLASSES; c++) begin
        for (o = 0; o < N; o++) begin
          alloc_req_t r;
          r = '0;
          if (voq[i][c][o].size() != 0 && cyc >= head_vis[i][c][o] && !hidden[i][c][o]) begin
            msg = voq[i][c][o][0];
            if (msg.since < head_vis[i][c][o]) msg.since = head_vis[i][c][o];
            r.valid = 1'b1;
            r.len = LEN_W'(msg.len);
            r.ordered = msg.ordered;
            r.vc = VC_W'(msg.vc);
            r.aged = (age_cycles != 0 && cyc - msg.since >= age_cycles) || aged_random[i][c][o];
            if (p_aged_random != 0 && chance(20)) aged_random[i][c][o] = chance(p_aged_random);
            r.aged = r.aged || aged_random[i][c][o];
            // the second message, which the allocator takes in place of a
            // head it granted in the cycle before
            if (GNT_REG && voq[i][c][o].size() >= 2) begin
              r.next_valid = 1'b1;
              r.next_len = LEN_W'(voq[i][c][o][1].len);
              r.next_ordered = voq[i][c][o][1].ordered;
              r.next_vc = VC_W'(voq[i][c][o][1].vc);
            end
            if (wait_since[i][o] < 0) begin
              wait_since[i][o] = cyc;
              wait_grants[i][o] = 0;
            end
          end else if (voq[i][c][o].size() == 0) begin
            aged_random[i][c][o] = 1'b0;
          end
          req[i][c][o] = r;
          if (r.valid) pair_offered[i][o] = 1'b1;
        end
      end
    end
  endfunction

  function automatic bit drained();
    for (int o = 0; o < N; o++) begin
      if (ebuf_total[o] != 0) return 1'b0;
      for (int i = 0; i < N; i++)
        for (int c = 0; c < NUM_CLASSES; c++) if (voq[i][c][o].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic configure();
    p_new = 300;
    p_ordered = 300;
    p_long = 0;
    p_drain = 900;
    drain_phase = 0;
    age_cycles = 0;
    p_aged_random = 0;
    traffic_cycles = 5000;
    hot_outputs = 0;
    pair_bound = 0;
    only_class = -1;
    directed = "";
    // The test's kind follows the build's name
    test_kind = test_name;
    for (int k = 0; k < test_name.len(); k++) begin
      if (test_name[k] == "_") begin
        test_kind = test_name.substr(k + 1, test_name.len() - 1);
        break;
      end
    end
    case (test_kind)
      "random": begin
        age_cycles = 200;
        required_covers = '{"multi_flit_grant", "ordered_grant", "class_priority_at_output"};
      end
      "credit": begin
        p_new = 700;
        p_drain = 400;
        drain_phase = 300;
        hot_outputs = 3;
        // A data VC with its reserve part used has no room once the shared
        // pool is empty, so the buffer fills only where full-length messages
        // take whole reserves
        p_long = 750;
        required_covers = '{"egress_buffer_full", "multi_flit_grant"};
      end
      "aged": begin
        p_new = 600;
        p_aged_random = 300;
        age_cycles = 60;
        required_covers = '{"aged_grant", "aged_beats_class", "reservation"};
      end
      "fair": begin
        p_new = 1000;
        p_drain = 1000;
        only_class = CLS_REQ;
        pair_bound = N * (N + 1);
        traffic_cycles = 6000;
        required_covers = '{"ordered_grant"};
      end
      "starve": begin
        directed = "starve";
        p_drain = 1000;
        traffic_cycles = 100;
        required_covers = '{"aged_grant"};
      end
      "busy": begin
        directed = "busy";
        p_drain = 1000;
        traffic_cycles = 2 * ReserveBound;
        required_covers = '{"busy_target_granted", "reservation"};
      end
      "turn": begin
        directed = "turn";
        p_drain = 1000;
        traffic_cycles = 200;
        required_covers = '{"response_behind_data", "response_granted", "multi_flit_grant"};
      end
      "share": begin
        directed = "share";
        p_drain = 1000;
        add_share_phase(32'h0001_0108);
        add_share_phase(32'h0801_0101);
        add_share_phase(32'h0403_0201);
        add_share_phase(32'h0000_0000);
        required_covers = '{"share_phase_checked", "last_flit_of_deficit", "multi_flit_grant"};
      end
      // Requests 255, snoops 255, responses 255 and data 1, then requests 8,
      // snoops 158, responses 176 and data 201
      "share_aged": begin
        directed = "share";
        p_drain = 1000;
        age_cycles = AGE_CYCLES;
        add_share_phase(32'h01ff_ffff);
        add_share_phase(32'hc9b0_9e08);
        required_covers = '{"share_phase_checked", "aged_grant", "aged_grant_without_deficit",
                           "multi_flit_grant"};
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    if (GNT_REG && test_kind == "random") begin
      required_covers.push_back("fast_grant");
      required_covers.push_back("back_to_back_grant");
      required_covers.push_back("second_granted");
    end
    // A cycle of the allocator costs the simulator about N * N work, and
    // twice that with the registered grant, so those builds run fewer cycles
    if (directed == "") begin
      if (N >= 32) traffic_cycles = traffic_cycles / 5;
      else if (N >= 16 && GNT_REG) traffic_cycles = traffic_cycles * 3 / 10;
      else if (N >= 16) traffic_cycles = traffic_cycles * 3 / 5;
    end
  endtask

  initial begin
    int drain_start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "alloc_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    if (!$value$plusargs("max_errors=%d", max_errors)) max_errors = 20;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    configure();
    // Class weights of 0 to 8 flits a round. In the turn test a response
    // weight of 1 hands the turn to data after every response, and a data
    // weight of MAX_MSG_FLITS lets data keep it for exactly one 5-flit
    // message, so a response waits behind data, but behind one message only.
    for (int c = 0; c < NUM_CLASSES; c++) weights[c] = CLASS_WEIGHT_W'(urand(9));
    if (directed == "share") weights = share_weights[0];
    if (directed == "turn") begin
      weights = CSR_CTRL_RESET.class_weight;
      weights[CLS_RSP] = CLASS_WEIGHT_W'(1);
      weights[CLS_DAT] = CLASS_WEIGHT_W'(MAX_MSG_FLITS);
    end
    $display("%s: seed %0d, %0d x %0d, %0d VCs per class, class weights %h", test_name, seed, N, N,
             VCS_PER_CLASS, weights);

    errors = 0;
    grant_count = 0;
    msg_count = 0;
    max_wait = 0;
    drain_stall = 1'b0;
    drain_count = 0;
    rsp_since = -1;
    busy_target_done = 1'b0;
    for (int i = 0; i < N; i++) begin
      buf_crd[i] = '0;
      for (int c = 0; c < NUM_CLASSES; c++)
        for (int o = 0; o < N; o++) begin
          req[i][c][o] = '0;
          head_vis[i][c][o] = 0;
          aged_random[i][c][o] = 1'b0;
          hidden[i][c][o] = 1'b0;
        end
    end
    reset_model();
    rst_n = 1'b0;
    cyc = 0;
    drain_start = -1;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      if (drain_phase != 0 && cyc % drain_phase == 0) drain_stall = (cyc < traffic_cycles) && !drain_stall;
      gen_requests();
      drain(buf_crd);
      #1;
      if (directed == "turn") check_turn();
      if (directed == "share") check_share();
      if (directed == "busy") check_busy();
      check_grants();
      check_waits();
      apply_reservations();
      apply_returns();
      update_room();

      if (cyc >= traffic_cycles) begin
        if (drain_start < 0) drain_start = cyc;
        if (drained()) finish_test();
        if (cyc >= drain_start + DRAIN_LIMIT) begin
          fail($sformatf("watchdog: requests still waiting %0d cycles after traffic stopped", DRAIN_LIMIT));
          finish_test();
        end
      end
      if (cyc >= MAX_CYCLES - 2) begin
        fail("watchdog: cycle limit reached");
        finish_test();
      end
      cyc++;
    end
  end

endmodule
