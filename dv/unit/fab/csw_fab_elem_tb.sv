// Unit testbench of csw_fab_elem with its own reference model

module csw_fab_elem_tb
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 256,
    // Input buffers as the multistage fabric sizes them: the VC reserves and
    // a 32-flit shared part. The downstream buffers are egress buffers.
    parameter int unsigned BUF_DEPTH = VCS_PER_CLASS * (NUM_CLASSES - 1 + MAX_MSG_FLITS) + 32,
    parameter int unsigned OUT_DEPTH = 64,
    // Requests leave this many shared downstream flits to the other classes
    parameter int unsigned OUT_REQ_KEEP = 16,
    // Flits one (class, output) queue of a downstream buffer may hold, 0 for
    // no cap
    parameter int unsigned OUT_QUEUE_CAP = 0,
    // Flits the queues of one egress port may hold together downstream
    parameter int unsigned OUT_OUTPUT_CAP = 20,
    // Egress ports the element queues by: 8 as an output element, 16 or 32 as
    // a middle element, whose input i reaches output element j only through
    // output j*L + (i mod L)
    parameter int unsigned NUM_DEST = 8
);

  localparam int N = 8;
  localparam int NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int MAX_CYCLES = 300000;
  localparam int MAX_ERRORS = 20;
  localparam int DRAIN_LIMIT = 20000;
  localparam int ELEM_LATENCY = 2;
  localparam int EMPTY_SLACK = 3;
  localparam int IDLE_LIMIT = 64;
  localparam logic [15:0] ID_MARK = 16'hFAB8;
  localparam int PLANES = 64 / NUM_DEST;
  localparam int DEST_W = $clog2(NUM_DEST);

  // Output that queue t of input i leads to
  function automatic int out_of(int i, int t);
    return (NUM_DEST == N) ? t : (t / N) * PLANES + i % PLANES;
  endfunction

  typedef logic [FLIT_W-1:0] flit_t;

  class fmsg_c;
    int    id;
    int    src;
    int    out;
    int    cls;
    int    vc;
    int    len;
    int    src_port;
    int    dst_port;
    flit_t flit[$];
    int    sent;
    int    head_in;
    int    tail_in;
    int    head_out;
    int    out_vc;
    int    got;
    bit    lost;
    bit    ordered;
    int    domain_vc;
  endclass

  // Queue of a message in the element
  function automatic int key_of(fmsg_c m);
    return (NUM_DEST == N) ? m.out : m.dst_port;
  endfunction

  // DUT connections
  logic      clk;
  logic      rst_n;
  logic [7:0] age_limit;
  class_weight_t weights;
  logic      tick;
  fab_meta_t in_meta [N];
  flit_t     in_data [N];
  logic [2:0] in_tag [N];
  buf_crd_t  crd     [N];
  logic [DEST_W-1:0] crd_out [N];
  fab_meta_t out_meta[N];
  flit_t     out_data[N];
  buf_crd_t  buf_crd [N];
  logic [2:0] buf_crd_out [N];
  logic      empty;

  csw_fab_elem #(
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W(FLIT_W),
      .BUF_DEPTH(BUF_DEPTH),
      .OUT_DEPTH(OUT_DEPTH),
      .OUT_REQ_KEEP(OUT_REQ_KEEP),
      .OUT_QUEUE_CAP(OUT_QUEUE_CAP),
      .OUT_OUTPUT_CAP(OUT_OUTPUT_CAP),
      .NUM_DEST(NUM_DEST)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .age_limit_i(age_limit),
      .tick_i(tick),
      .class_weight_i(weights),
      .in_meta_i(in_meta),
      .in_data_i(in_data),
      .in_tag_i(in_tag),
      .crd_o(crd),
      .crd_dest_o(crd_out),
      .out_meta_o(out_meta),
      .out_data_o(out_data),
      .buf_crd_i(buf_crd),
      .buf_crd_dest_i(buf_crd_out),
      .empty_o(empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs, per mille unless noted
  string test_name;
  int    seed;
  int    p_new;
  int    traffic_cycles;
  int    hot_outputs;
  int    only_class;
  int    sink_lat;
  int    fair_bound;
  int    reset_period;
  int    stall_period;
  int    stall_len;
  bit    exact_room;
  bit    pass_blocked;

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

  function automatic flit_t rand_flit();
    flit_t value;
    for (int i = 0; i < FLIT_W / 32; i++) value[i*32+:32] = rnd32();
    return value;
  endfunction

  // Checking and reporting
  int    cyc;
  int    errors;
  int    msg_count;
  int    delivered;
  int    lost_count;
  int    cover_count[string];
  string required_covers[$];

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s cycle %0d: %s", test_name, cyc, text);
    if (errors == MAX_ERRORS) begin
      $display("ERROR %s: error limit reached", test_name);
      finish_test();
    end
  endtask

  function automatic void cover_hit(string name);
    if (cover_count.exists(name)) cover_count[name]++;
    else cover_count[name] = 1;
  endfunction

  task automatic finish_test();
    foreach (required_covers[i]) begin
      if (!cover_count.exists(required_covers[i])) begin
        errors++;
        $display("ERROR %s: cover point %s not reached", test_name, required_covers[i]);
      end
    end
    foreach (cover_count[name]) $display("cover %s %0d", name, cover_count[name]);
    $display("%s: %0d messages sent, %0d delivered, %0d lost to reset, %0d cycles, %0d errors",
             test_name, msg_count, delivered, lost_count, cyc, errors);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $fflush();
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  endtask

  // Buffer credit rules of the element's own buffers and of the downstream
  // buffer: a reserve per VC that covers its longest message, and a shared
  // pool. A freed flit goes back to the shared pool while its VC has flits
  // charged there.
  function automatic int max_len(int cls);
    return (cls == CLS_DAT) ? MAX_MSG_FLITS : 1;
  endfunction

  function automatic int reserve_of(int v);
    return max_len(v / VCS_PER_CLASS);
  endfunction

  function automatic int shared_size(int depth);
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += reserve_of(v);
    return depth - total;
  endfunction

  // Upstream senders: credit view of each input buffer
  int     in_res     [N][NUM_VCS];
  int     in_charged [N][NUM_VCS];
  int     in_shared  [N];
  int     in_held    [N][NUM_VCS];
  fmsg_c  in_q       [N][$];
  fmsg_c  in_cur     [N];

  // Downstream buffers: flits held per VC, each with its leave cycle
  int     dn_res     [N][NUM_VCS];
  int     dn_charged [N][NUM_VCS];
  int     dn_shared  [N];
  int     dn_leave   [N][NUM_VCS][$];
  // Next-stage tag of each flit downstream, flits per (class, tag) queue
  // there and per (class, output) queue of the element's own buffers
  int     dn_tag     [N][NUM_VCS][$];
  int     dn_queue   [N][NUM_CLASSES][N];
  int     in_queue   [N][NUM_CLASSES][NUM_DEST];
  int     cap_since  [N][NUM_CLASSES][N];
  bit     dn_stall   [N];

  // Expected order per (input, class, output), and the open message per output
  fmsg_c  fifo       [N][NUM_CLASSES][NUM_DEST][$];
  fmsg_c  by_id      [int];
  fmsg_c  out_open   [N];
  fmsg_c  vc_open    [N][NUM_VCS];
  int     held_flits;
  int     last_departure[N];
  int     last_out[N];
  int     room_since[N][NUM_VCS];
  int     held_since;
  int     empty_since;

  // Queue caps downstream. A queue is open while the queues of its egress
  // port hold fewer than OUT_OUTPUT_CAP flits together and it holds fewer
  // than its class's share: OUT_OUTPUT_CAP * w(c) / W, at least 1 and at
  // most OUT_QUEUE_CAP, where W sums w(c) and the weights of the other
  // classes that hold flits for the port.
  function automatic int weight_of(int c);
    return (weights[c] == 0) ? 1 : int'(weights[c]);
  endfunction

  function automatic int class_share(int o, int c, int t);
    int sum = weight_of(c);
    int share;
    for (int k = 0; k < NUM_CLASSES; k++) begin
      if (k != c && dn_queue[o][k][t] > 0) sum += weight_of(k);
    end
    share = int'(OUT_OUTPUT_CAP) * weight_of(c) / sum;
    if (share < 1) share = 1;
    if (share > int'(OUT_QUEUE_CAP)) share = int'(OUT_QUEUE_CAP);
    return share;
  endfunction

  function automatic bit queue_open(int o, int c, int t);
    int port_flits = 0;
    if (OUT_QUEUE_CAP == 0) return 1'b1;
    for (int k = 0; k < NUM_CLASSES; k++) port_flits += dn_queue[o][k][t];
    return port_flits < int'(OUT_OUTPUT_CAP) && dn_queue[o][c][t] < class_share(o, c, t);
  endfunction

  function automatic int in_total(int i);
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += in_held[i][v];
    return total;
  endfunction

  function automatic bit room_in(int i, int v, int len);
    int need = exact_room ? len : max_len(v / VCS_PER_CLASS);
    return in_res[i][v] + in_shared[i] >= need;
  endfunction

  function automatic void take_room(ref int res[N][NUM_VCS], ref int charged[N][NUM_VCS],
                                    ref int shared[N], input int p, input int v);
    if (res[p][v] > 0) res[p][v]--;
    else begin
      shared[p]--;
      charged[p][v]++;
    end
  endfunction

  function automatic void give_room(ref int res[N][NUM_VCS], ref int charged[N][NUM_VCS],
                                    ref int shared[N], input int p, input int v);
    if (charged[p][v] > 0) begin
      charged[p][v]--;
      shared[p]++;
    end else res[p][v]++;
  endfunction

  function automatic void reset_model();
    for (int p = 0; p < N; p++) begin
      in_shared[p] = shared_size(BUF_DEPTH);
      dn_shared[p] = shared_size(OUT_DEPTH);
      in_cur[p] = null;
      in_q[p].delete();
      last_departure[p] = -1;
      last_out[p] = 0;
      for (int v = 0; v < NUM_VCS; v++) room_since[p][v] = -1;
      out_open[p] = null;
      dn_stall[p] = 1'b0;
      for (int v = 0; v < NUM_VCS; v++) begin
        in_res[p][v] = reserve_of(v);
        in_charged[p][v] = 0;
        in_held[p][v] = 0;
        dn_res[p][v] = reserve_of(v);
        dn_charged[p][v] = 0;
        dn_leave[p][v].delete();
        dn_tag[p][v].delete();
        vc_open[p][v] = null;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int o = 0; o < N; o++) begin
          dn_queue[p][c][o] = 0;
        end
        for (int o = 0; o < NUM_DEST; o++) begin
          in_queue[p][c][o] = 0;
          cap_since[p][c][o] = -1;
        end
      end
      for (int c = 0; c < NUM_CLASSES; c++) for (int o = 0; o < NUM_DEST; o++) fifo[p][c][o].delete();
    end
    by_id.delete();
    held_flits = 0;
    held_since = 0;
    empty_since = 0;
  endfunction

  // New message at input i for output o
  function automatic fmsg_c make_msg(int i, int c, int o, int len = -1);
    fmsg_c m = new;
    hdr_t  h = '0;
    flit_t f;
    int    ops[$];
    case (c)
      CLS_REQ: ops = '{0, 1, 2, 3};
      CLS_SNP: ops = '{8, 9, 10, 11};
      CLS_RSP: ops = '{16, 17, 18, 19, 20, 21, 22};
      default: ops = '{24, 25, 26, 27, 28, 29};
    endcase
    m.id = msg_count++;
    m.src = i;
    // A middle element's input reaches only the outputs of its plane
    if (NUM_DEST != N) o = (o / PLANES) * PLANES + i % PLANES;
    m.out = o;
    m.cls = c;
    m.len = (len >= 0) ? len : ((c == CLS_DAT) ? 1 + urand(MAX_PAYLOAD_FLITS) : 0);
    m.src_port = urand(MAX_PORTS);
    // With a cap the next stage queues by the low port bits, so spread them
    m.dst_port = (NUM_DEST == N) ? (urand(MAX_PORTS / N) * N + o) : ((o / PLANES) * N + urand(N));
    m.vc = -1;
    m.head_in = -1;
    m.tail_in = -1;
    m.head_out = -1;
    m.got = 0;
    h.opcode = opcode_e'(ops[urand(ops.size())]);
    h.dst_id = NODE_W'(urand(62));
    h.src_id = NODE_W'(urand(62));
    h.txn_id = TXN_W'(rnd32());
    h.addr = {rnd32(), rnd32()};
    h.len = LEN_W'(m.len);
    h.ordered = (c == CLS_REQ || c == CLS_DAT) && chance(300);
    h.domain = DOMAIN_W'(urand(16));
    m.ordered = h.ordered;
    m.domain_vc = int'(h.domain) % VCS_PER_CLASS;
    f = rand_flit();
    f[HDR_W-1:0] = h;
    f[HDR_W+:32] = m.id;
    f[HDR_W+32+:16] = ID_MARK;
    m.flit.push_back(f);
    for (int k = 1; k <= m.len; k++) begin
      f = rand_flit();
      f[31:0] = m.id;
      f[39:32] = 8'(k);
      m.flit.push_back(f);
    end
    by_id[m.id] = m;
    return m;
  endfunction

  // Upstream: one message at a time on each input, whole, on a VC with room
  task automatic drive_inputs();
    for (int i = 0; i < N; i++) begin
      fmsg_c m;
      int    k;
      in_meta[i] = '0;
      in_data[i] = rand_flit();
      in_tag[i] = 3'(urand(N));
      if (in_cur[i] == null && in_q[i].size() != 0) begin
        int vcs[$];
        int pick = 0;
        bit [NUM_CLASSES-1:0] blocked = '0;
        // With pass_blocked, a message may pass blocked ones of other
        // classes, which keeps the order within each class
        for (int j = 0; j < in_q[i].size(); j++) begin
          m = in_q[i][j];
          pick = j;
          vcs.delete();
          if (blocked[m.cls]) continue;
          // An ordered message travels on its domain's VC at every stage
          for (int vc = 0; vc < VCS_PER_CLASS; vc++) begin
            if (m.ordered && vc != m.domain_vc) continue;
            if (room_in(i, m.cls * VCS_PER_CLASS + vc, m.len + 1)) vcs.push_back(vc);
          end
          if (vcs.size() != 0 || !pass_blocked) break;
          blocked[m.cls] = 1'b1;
        end
        if (vcs.size() != 0) begin
          in_q[i].delete(pick);
          m.vc = vcs[urand(vcs.size())];
          in_cur[i] = m;
          for (k = 0; k <= m.len; k++) begin
            take_room(in_res, in_charged, in_shared, i, m.cls * VCS_PER_CLASS + m.vc);
          end
        end
      end
      m = in_cur[i];
      if (m == null) continue;
      k = m.sent;
      in_meta[i].valid = 1'b1;
      in_meta[i].src_port = PORT_W'(m.src_port);
      in_meta[i].dst_port = PORT_W'(m.dst_port);
      in_meta[i].cls = cls_e'(m.cls);
      in_meta[i].vc = VC_W'(m.vc);
      in_meta[i].head = (k == 0);
      in_meta[i].last = (k == m.len);
      in_data[i] = m.flit[k];
      if (k == 0) begin
        in_tag[i] = 3'(m.out);
        m.head_in = cyc;
        fifo[i][m.cls][key_of(m)].push_back(m);
      end
      in_held[i][m.cls*VCS_PER_CLASS+m.vc]++;
      in_queue[i][m.cls][key_of(m)]++;
      if (in_total(i) == BUF_DEPTH) cover_hit("input_buffer_full");
      held_flits++;
      m.sent++;
      if (k == m.len) begin
        m.tail_in = cyc;
        in_cur[i] = null;
      end
    end
  endtask

  // Credits of the input buffers coming back
  task automatic take_input_credits();
    for (int i = 0; i < N; i++) begin
      int v;
      if (crd[i].valid !== 1'b1) continue;
      if (int'(crd[i].vc) >= VCS_PER_CLASS) begin
        fail($sformatf("input %0d credit for VC %0d beyond the build", i, crd[i].vc));
        continue;
      end
      v = int'(crd[i].cls) * VCS_PER_CLASS + int'(crd[i].vc);
      if (in_held[i][v] == 0) begin
        fail($sformatf("input %0d credit for VC %0d.%0d with no flit of it in the buffer", i,
                       crd[i].cls, crd[i].vc));
        continue;
      end
      in_held[i][v]--;
      if (in_queue[i][crd[i].cls][crd_out[i]] == 0) begin
        fail($sformatf("input %0d credit for class %0d output %0d with no flit of that queue", i,
                       crd[i].cls, crd_out[i]));
      end else begin
        in_queue[i][crd[i].cls][crd_out[i]]--;
      end
      give_room(in_res, in_charged, in_shared, i, v);
    end
  endtask

  // Downstream: flits leave after a random delay, one credit per cycle
  function automatic void drive_credits();
    for (int o = 0; o < N; o++) begin
      int cands[$];
      int v;
      int tag;
      buf_crd[o] = '0;
      buf_crd_out[o] = '0;
      if (stall_period != 0 && cyc % stall_period == o * 7 % stall_period) dn_stall[o] = 1'b1;
      if (stall_period != 0 && cyc % stall_period == (o * 7 + stall_len) % stall_period) begin
        dn_stall[o] = 1'b0;
      end
      if (dn_stall[o]) begin
        cover_hit("downstream_stall");
        continue;
      end
      for (v = 0; v < NUM_VCS; v++) begin
        if (dn_leave[o][v].size() != 0 && dn_leave[o][v][0] <= cyc) cands.push_back(v);
      end
      if (cands.size() == 0) continue;
      v = cands[urand(cands.size())];
      void'(dn_leave[o][v].pop_front());
      tag = dn_tag[o][v].pop_front();
      dn_queue[o][v/VCS_PER_CLASS][tag]--;
      give_room(dn_res, dn_charged, dn_shared, o, v);
      buf_crd_out[o] = 3'(tag);
      buf_crd[o].valid = 1'b1;
      buf_crd[o].cls = cls_e'(v / VCS_PER_CLASS);
      buf_crd[o].vc = VC_W'(v % VCS_PER_CLASS);
    end
  endfunction

  function automatic bit dn_full(int o);
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += dn_leave[o][v].size();
    return total == OUT_DEPTH;
  endfunction

  // Outputs: whole messages, on credit, in order, with their data
  task automatic check_outputs();
    for (int o = 0; o < N; o++) begin
      fab_meta_t mt = out_meta[o];
      fmsg_c     m;
      int        v;
      int        id;
      if (mt.valid === 1'b0) begin
        if (out_open[o] != null) begin
          fail($sformatf("output %0d: gap inside message %0d after flit %0d", o, out_open[o].id,
                         out_open[o].got));
          out_open[o] = null;
        end
        continue;
      end
      if ($isunknown(mt)) begin
        fail($sformatf("output %0d: unknown meta %p", o, mt));
        continue;
      end
      if (int'(mt.vc) >= VCS_PER_CLASS) begin
        fail($sformatf("output %0d: VC %0d beyond the build", o, mt.vc));
        continue;
      end
      v = int'(mt.cls) * VCS_PER_CLASS + int'(mt.vc);
      held_flits--;
      last_out[o] = cyc;

      if (mt.head) begin
        hdr_t h = out_data[o][HDR_W-1:0];
        if (out_open[o] != null) fail($sformatf("output %0d: header inside message %0d", o, out_open[o].id));
        if (vc_open[o][v] != null) begin
          fail($sformatf("output %0d: header on VC %0d while message %0d is open on it", o, v,
                         vc_open[o][v].id));
        end
        if (out_data[o][HDR_W+32+:16] != ID_MARK || !by_id.exists(int'(out_data[o][HDR_W+:32]))) begin
          fail($sformatf("output %0d: header of no message sent: %h", o, out_data[o]));
          out_open[o] = null;
          continue;
        end
        id = int'(out_data[o][HDR_W+:32]);
        m = by_id[id];
        if (m.lost) begin
          fail($sformatf("output %0d: message %0d delivered after a reset lost it", o, id));
          continue;
        end
        if (m.head_out >= 0) begin
          fail($sformatf("output %0d: message %0d delivered twice", o, id));
          continue;
        end
        if (m.out != o) fail($sformatf("message %0d for output %0d left on output %0d", id, m.out, o));
        if (int'(mt.cls) != m.cls) fail($sformatf("message %0d of class %0d left on class %0d", id, m.cls, mt.cls));
        if (m.tail_in < 0 || cyc < m.tail_in + ELEM_LATENCY) begin
          fail($sformatf("message %0d header out in cycle %0d, tail in at %0d: not whole", id, cyc,
                         m.tail_in));
        end
        begin
          int t = key_of(m);
          if (fifo[m.src][m.cls][t].size() == 0 || fifo[m.src][m.cls][t][0] != m) begin
            fail($sformatf("message %0d from input %0d class %0d overtook message %0d to output %0d",
                           id, m.src, m.cls,
                           fifo[m.src][m.cls][t].size() ? fifo[m.src][m.cls][t][0].id : -1, o));
            for (int k = 0; k < fifo[m.src][m.cls][t].size(); k++) begin
              if (fifo[m.src][m.cls][t][k] == m) fifo[m.src][m.cls][t].delete(k);
            end
          end else begin
            void'(fifo[m.src][m.cls][t].pop_front());
          end
        end
        // Downstream room for the whole message, on the most generous view
        if (dn_res[o][v] + dn_shared[o] < m.len + 1) begin
          fail($sformatf("output %0d: message %0d of %0d flits on VC %0d with room for %0d", o, id,
                         m.len + 1, v, dn_res[o][v] + dn_shared[o]));
        end
        // Round robin: an input with a whole message waiting is served
        // within one turn of every other input
        if (fair_bound != 0 && last_departure[m.src] >= 0 &&
            m.tail_in + ELEM_LATENCY <= last_departure[m.src]) begin
          cover_hit("round_robin_checked");
          if (cyc - last_departure[m.src] > fair_bound) begin
            fail($sformatf("input %0d: %0d cycles between its messages to output %0d, bound %0d",
                           m.src, cyc - last_departure[m.src], o, fair_bound));
          end
        end
        last_departure[m.src] = cyc;
        if (m.ordered) begin
          cover_hit("ordered_message");
          if (int'(mt.vc) != m.domain_vc) begin
            fail($sformatf("output %0d: ordered message %0d left on VC %0d, its domain's VC is %0d",
                           o, id, mt.vc, m.domain_vc));
          end
        end
        m.head_out = cyc;
        m.out_vc = int'(mt.vc);
        out_open[o] = m;
        vc_open[o][v] = m;
        if (m.len > 0) cover_hit("multi_flit_message");
        if (cyc == m.tail_in + ELEM_LATENCY) cover_hit("cut_through_idle");
      end

      m = out_open[o];
      if (m == null) begin
        fail($sformatf("output %0d: payload flit with no open message", o));
        continue;
      end
      if (int'(mt.vc) != m.out_vc || int'(mt.cls) != m.cls) begin
        fail($sformatf("output %0d: flit %0d of message %0d on VC %0d.%0d, header on %0d.%0d", o,
                       m.got, m.id, mt.cls, mt.vc, m.cls, m.out_vc));
      end
      if (mt.head != (m.got == 0) || mt.last != (m.got == m.len)) begin
        fail($sformatf("output %0d: flit %0d of %0d-flit message %0d has head %0d last %0d", o,
                       m.got, m.len + 1, m.id, mt.head, mt.last));
      end
      if (int'(mt.src_port) != m.src_port || int'(mt.dst_port) != m.dst_port) begin
        fail($sformatf("output %0d: message %0d ports %0d->%0d, sent as %0d->%0d", o, m.id,
                       mt.src_port, mt.dst_port, m.src_port, m.dst_port));
      end
      if (out_data[o] !== m.flit[m.got]) begin
        fail($sformatf("output %0d: flit %0d of message %0d data differs", o, m.got, m.id));
      end
      take_room(dn_res, dn_charged, dn_shared, o, v);
      dn_leave[o][v].push_back(cyc + 1 + (sink_lat > 0 ? urand(sink_lat + 1) : 0));
      dn_tag[o][v].push_back(m.dst_port % N);
      dn_queue[o][m.cls][m.dst_port%N]++;
      // The cap closes a queue two cycles after the grant that fills it, so
      // one more message of up to MAX_MSG_FLITS can follow
      if (OUT_QUEUE_CAP != 0) begin
        if (dn_queue[o][m.cls][m.dst_port%N] >= int'(OUT_QUEUE_CAP)) cover_hit("queue_cap_reached");
        if (dn_queue[o][m.cls][m.dst_port%N] > int'(OUT_QUEUE_CAP + MAX_MSG_FLITS)) begin
          fail($sformatf("output %0d: class %0d queue %0d holds %0d flits downstream, cap %0d", o,
                         m.cls, m.dst_port % N, dn_queue[o][m.cls][m.dst_port%N], OUT_QUEUE_CAP));
        end
      end
      if (dn_full(o)) cover_hit("downstream_full");
      m.got++;
      if (m.got == m.len + 1) begin
        out_open[o] = null;
        vc_open[o][v] = null;
        delivered++;
      end
    end
  endtask

  // Progress: an output that has been idle for a while has no whole message
  // waiting for it while a VC of its class has room by the allocator's rule
  // and its queue downstream has been open by the caps.
  // Lost downstream credits or a stuck queue show up here.
  task automatic check_progress();
    for (int o = 0; o < N; o++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        // A request VC leaves the last OUT_REQ_KEEP shared flits to the others
        int usable = dn_shared[o];
        if (v / VCS_PER_CLASS == CLS_REQ) begin
          usable = (usable > int'(OUT_REQ_KEEP)) ? usable - int'(OUT_REQ_KEEP) : 0;
        end
        if (dn_res[o][v] + usable < max_len(v / VCS_PER_CLASS)) room_since[o][v] = -1;
        else if (room_since[o][v] < 0) room_since[o][v] = cyc;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int t = 0; t < N; t++) begin
          if (!queue_open(o, c, t)) cap_since[o][c][t] = -1;
          else if (cap_since[o][c][t] < 0) cap_since[o][c][t] = cyc;
        end
      end
      if (cyc - last_out[o] < IDLE_LIMIT) continue;
      for (int i = 0; i < N; i++) begin
        for (int c = 0; c < NUM_CLASSES; c++) for (int t = 0; t < NUM_DEST; t++) begin
          fmsg_c m;
          if (out_of(i, t) != o || fifo[i][c][t].size() == 0) continue;
          m = fifo[i][c][t][0];
          if (m.tail_in < 0 || m.tail_in + ELEM_LATENCY > last_out[o]) continue;
          if (cap_since[o][c][m.dst_port%N] < 0 || cyc - cap_since[o][c][m.dst_port%N] < IDLE_LIMIT) begin
            cover_hit("idle_output_at_cap");
            continue;
          end
          for (int vc = 0; vc < VCS_PER_CLASS; vc++) begin
            int v = c * VCS_PER_CLASS + vc;
            if (m.ordered && vc != m.domain_vc) continue;
            if (room_since[o][v] >= 0 && cyc - room_since[o][v] >= IDLE_LIMIT) begin
              fail($sformatf("output %0d idle for %0d cycles while message %0d from input %0d waits, VC %0d.%0d has room for %0d and its queue holds %0d flits of share %0d",
                             o, cyc - last_out[o], m.id, i, c, vc, dn_res[o][v] + dn_shared[o],
                             dn_queue[o][c][m.dst_port%N], class_share(o, c, m.dst_port % N)));
              last_out[o] = cyc;
              return;
            end
          end
          cover_hit("idle_output_without_room");
        end
      end
    end
  endtask

  // Empty flag against the flits the model holds, with a little slack
  task automatic check_empty();
    if (held_flits < 0) fail("more flits left than entered");
    if (held_flits == 0) held_since = cyc;
    else empty_since = cyc;
    if (cyc - held_since > EMPTY_SLACK && empty !== 1'b0) begin
      fail($sformatf("empty_o is %b with %0d flits inside since cycle %0d", empty, held_flits,
                     held_since));
    end
    if (cyc - empty_since > EMPTY_SLACK && empty !== 1'b1) begin
      fail($sformatf("empty_o is %b with no flit held_flits since cycle %0d", empty, empty_since));
    end
  endtask

  function automatic void gen_traffic();
    if (cyc >= traffic_cycles) return;
    for (int i = 0; i < N; i++) begin
      int c;
      int o;
      if (!chance(p_new) || in_q[i].size() >= 6) continue;
      c = (only_class >= 0) ? only_class : urand(NUM_CLASSES);
      o = (hot_outputs != 0) ? urand(hot_outputs) : urand(N);
      in_q[i].push_back(make_msg(i, c, o));
    end
  endfunction

  function automatic bit drained();
    if (held_flits != 0) return 1'b0;
    for (int p = 0; p < N; p++) begin
      if (in_q[p].size() != 0 || in_cur[p] != null) return 1'b0;
      for (int v = 0; v < NUM_VCS; v++) if (dn_leave[p][v].size() != 0 || in_held[p][v] != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Everything delivered, every credit home
  task automatic end_checks();
    foreach (by_id[id]) begin
      if (by_id[id].lost) continue;
      if (by_id[id].head_out < 0 || by_id[id].got != by_id[id].len + 1) begin
        fail($sformatf("message %0d from input %0d to output %0d not delivered whole", id,
                       by_id[id].src, by_id[id].out));
      end
    end
    for (int p = 0; p < N; p++) begin
      if (in_shared[p] != shared_size(BUF_DEPTH)) fail($sformatf("input %0d: shared credits %0d of %0d", p, in_shared[p], shared_size(BUF_DEPTH)));
      if (dn_shared[p] != shared_size(OUT_DEPTH)) fail($sformatf("output %0d: shared room %0d of %0d", p, dn_shared[p], shared_size(OUT_DEPTH)));
      for (int v = 0; v < NUM_VCS; v++) begin
        if (in_res[p][v] != reserve_of(v)) fail($sformatf("input %0d VC %0d: reserve %0d of %0d", p, v, in_res[p][v], reserve_of(v)));
      end
    end
    if (empty !== 1'b1) fail("empty_o low after the drain");
  endtask

  // Reset in mid-traffic: every flit inside is lost, the upstream and
  // downstream buffers of the stages around are reset with it
  function automatic void reset_lost();
    foreach (by_id[id]) begin
      fmsg_c m = by_id[id];
      if (m.head_in >= 0 && m.got != m.len + 1 && !m.lost) begin
        m.lost = 1'b1;
        lost_count++;
      end
    end
    for (int p = 0; p < N; p++) begin
      in_cur[p] = null;
      out_open[p] = null;
      last_departure[p] = -1;
      last_out[p] = cyc;
      for (int v = 0; v < NUM_VCS; v++) begin
        in_res[p][v] = reserve_of(v);
        in_charged[p][v] = 0;
        in_held[p][v] = 0;
        dn_res[p][v] = reserve_of(v);
        dn_charged[p][v] = 0;
        dn_leave[p][v].delete();
        dn_tag[p][v].delete();
        vc_open[p][v] = null;
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int o = 0; o < N; o++) begin
          dn_queue[p][c][o] = 0;
        end
        for (int o = 0; o < NUM_DEST; o++) begin
          in_queue[p][c][o] = 0;
          cap_since[p][c][o] = -1;
        end
      end
      in_shared[p] = shared_size(BUF_DEPTH);
      dn_shared[p] = shared_size(OUT_DEPTH);
      for (int c = 0; c < NUM_CLASSES; c++) for (int o = 0; o < NUM_DEST; o++) fifo[p][c][o].delete();
    end
    held_flits = 0;
  endfunction

  task automatic reset_step();
    @(negedge clk);
    for (int p = 0; p < N; p++) begin
      if (out_meta[p].valid !== 1'b0 || crd[p].valid !== 1'b0) begin
        fail($sformatf("port %0d: output flit or credit during reset", p));
      end
      in_meta[p] = '0;
      buf_crd[p] = '0;
      buf_crd_out[p] = '0;
    end
    cyc++;
  endtask

  // One cycle of the bench
  task automatic step();
    @(negedge clk);
    if (reset_period != 0 && cyc % reset_period == reset_period / 2 && cyc < traffic_cycles) begin
      // The stages around reset with the element, so their registered
      // outputs clear at once
      rst_n = 1'b0;
      for (int p = 0; p < N; p++) begin
        in_meta[p] = '0;
        buf_crd[p] = '0;
        buf_crd_out[p] = '0;
      end
      reset_lost();
      cover_hit("reset_in_traffic");
      repeat (3 + urand(4)) reset_step();
      @(negedge clk);
      rst_n = 1'b1;
      $display("reset released at cycle %0d, time %0t", cyc, $time);
      // A flit on every input in the first cycle after reset
      for (int i = 0; i < N; i++) if (in_q[i].size() == 0) in_q[i].push_back(make_msg(i, urand(NUM_CLASSES), urand(N)));
      drive_inputs();
      drive_credits();
      cyc++;
      return;
    end
    check_outputs();
    take_input_credits();
    check_empty();
    check_progress();
    gen_traffic();
    drive_inputs();
    drive_credits();
    tick = (cyc % TICK_CYCLES) == 0;
    cyc++;
  endtask

  // The class order and the age override at one output. Inputs 0 and 1 keep
  // the output busy with data, input 2 offers one request. With the age
  // override off the request goes by the class order, so it waits at most
  // for the data message on the output and the rest of the data class's
  // deficit, which a 5-flit message can overdraw by 4 flits.
  task automatic run_priority();
    fmsg_c req;
    int    o = 5;
    int    waited;
    int    aged_at;
    for (int round = 0; round < 4; round++) begin
      int order_bound;
      age_limit = 8'(round == 0 ? 0 : 1 + round);
      for (int c = 0; c < NUM_CLASSES; c++) weights[c] = CLASS_WEIGHT_W'(urand(9));
      order_bound = ((weights[CLS_DAT] == 0) ? 1 : int'(weights[CLS_DAT])) + MAX_MSG_FLITS - 1 +
          MAX_MSG_FLITS + ELEM_LATENCY + 2;
      // data streams first, then the request once they are flowing
      for (int k = 0; k < 6; k++) begin
        in_q[0].push_back(make_msg(0, CLS_DAT, o, MAX_PAYLOAD_FLITS - 1));
        in_q[1].push_back(make_msg(1, CLS_DAT, o, MAX_PAYLOAD_FLITS - 1));
      end
      repeat (12) step();
      req = make_msg(2, CLS_REQ, o);
      in_q[2].push_back(req);
      waited = 0;
      while (req.head_out < 0 && waited < 4000) begin
        if (in_q[0].size() < 2) in_q[0].push_back(make_msg(0, CLS_DAT, o, MAX_PAYLOAD_FLITS - 1));
        if (in_q[1].size() < 2) in_q[1].push_back(make_msg(1, CLS_DAT, o, MAX_PAYLOAD_FLITS - 1));
        step();
        waited++;
      end
      // Age counts whole ticks, so the first tick can come one cycle after
      // the request arrived
      aged_at = req.tail_in + (int'(age_limit) + 1) * TICK_CYCLES;
      if (req.head_out < 0) begin
        fail($sformatf("request at input 2 never granted with age limit %0d", age_limit));
      end else begin
        if (req.head_out > req.tail_in + order_bound) begin
          fail($sformatf("request granted in cycle %0d over steady data, later than %0d by the class order (weights %h)",
                         req.head_out, req.tail_in + order_bound, weights));
        end
        if (age_limit != 0 && req.head_out > aged_at + MAX_MSG_FLITS + ELEM_LATENCY + 2) begin
          fail($sformatf("aged request granted in cycle %0d, later than %0d", req.head_out,
                         aged_at + MAX_MSG_FLITS + ELEM_LATENCY + 2));
        end
        if (age_limit == 0) cover_hit("class_order_request_granted");
        else cover_hit("request_granted_with_age_limit");
      end
      // let everything go
      if (req.head_out < 0) age_limit = 8'd1;
      waited = 0;
      while (!drained() && waited < DRAIN_LIMIT) begin
        step();
        waited++;
      end
    end
  endtask

  // Aged classes at one output. Every input floods output 5 (an output of
  // its plane in a middle element) with single-flit responses and data of
  // one payload flit for several egress ports, so input 0's response and
  // data queues stay aged. Then input 0
  // sends one snoop, and later one request, to the same output. Each must
  // be granted within the element's bound for an aged head: its class is
  // offered at the latest on the fourth aged grant of its pair, and an aged
  // pair is granted within the allocator's reservation bound.
  task automatic run_aged();
    localparam int AgedBound = NUM_CLASSES * N * MAX_MSG_FLITS * (N + 1);
    int    o = 5;
    int    lone_cls[2] = '{CLS_SNP, CLS_REQ};
    int    waited;
    int    aged_at;
    fmsg_c lone;
    age_limit = 8'd1;
    for (int k = 0; k < 2; k++) begin
      lone = null;
      waited = 0;
      while ((lone == null || lone.head_out < 0) && waited < 4000 + 2 * AgedBound) begin
        for (int i = 0; i < N; i++) begin
          if (in_q[i].size() < 2 && !(i == 0 && lone != null && lone.tail_in < 0)) begin
            in_q[i].push_back(urand(2) == 0 ? make_msg(i, CLS_RSP, o, 0) : make_msg(i, CLS_DAT, o, 1));
          end
        end
        if (waited == 400) begin
          lone = make_msg(0, lone_cls[k], o, 0);
          in_q[0].push_back(lone);
        end
        step();
        waited++;
      end
      if (lone.head_out < 0) begin
        fail($sformatf("class %0d message at input 0 not granted in %0d cycles beside aged data and responses of the same input",
                       lone_cls[k], waited - 400));
      end else begin
        aged_at = lone.tail_in + (int'(age_limit) + 1) * TICK_CYCLES;
        $display("aged: class %0d message granted %0d cycles after its tail, %0d after it was aged (bound %0d)",
                 lone_cls[k], lone.head_out - lone.tail_in, lone.head_out - aged_at, AgedBound);
        if (lone.head_out > aged_at + AgedBound + ELEM_LATENCY) begin
          fail($sformatf("class %0d message granted in cycle %0d, later than %0d", lone_cls[k],
                         lone.head_out, aged_at + AgedBound + ELEM_LATENCY));
        end
        cover_hit("aged_class_granted");
      end
      waited = 0;
      while (!drained() && waited < DRAIN_LIMIT) begin
        step();
        waited++;
      end
    end
  endtask

  // A single message into an idle element leaves two cycles after its tail
  task automatic run_latency();
    fmsg_c m;
    for (int k = 0; k < 40; k++) begin
      int i = urand(N);
      int c = urand(NUM_CLASSES);
      m = make_msg(i, c, urand(N));
      in_q[i].push_back(m);
      repeat (MAX_MSG_FLITS + 8) step();
      if (m.head_out != m.tail_in + ELEM_LATENCY) begin
        fail($sformatf("idle element: message %0d of %0d flits left %0d cycles after its tail, expected %0d",
                       m.id, m.len + 1, m.head_out - m.tail_in, ELEM_LATENCY));
      end
    end
  endtask

  task automatic configure();
    p_new = 250;
    traffic_cycles = 8000;
    hot_outputs = 0;
    only_class = -1;
    sink_lat = 4;
    fair_bound = 0;
    reset_period = 0;
    stall_period = 0;
    stall_len = 0;
    exact_room = 1'b0;
    pass_blocked = 1'b0;
    age_limit = 8'h10;
    weights = CSR_CTRL_RESET.class_weight;
    case (test_name.substr(test_name.len() - 5, test_name.len() - 1))
      "andom": begin
        required_covers = '{"multi_flit_message", "cut_through_idle", "ordered_message"};
      end
      "stall": begin
        p_new = 600;
        hot_outputs = 3;
        sink_lat = 12;
        stall_period = 400;
        stall_len = 150;
        exact_room = 1'b1;
        pass_blocked = 1'b1;
        required_covers = '{"downstream_full", "downstream_stall", "multi_flit_message",
                           "input_buffer_full"};
        if (OUT_QUEUE_CAP != 0) required_covers.push_back("queue_cap_reached");
      end
      "ority": begin
        traffic_cycles = 0;
        sink_lat = 0;
        required_covers = '{"class_order_request_granted", "request_granted_with_age_limit"};
      end
      "_fair": begin
        p_new = 1000;
        only_class = CLS_REQ;
        hot_outputs = 1;
        sink_lat = 0;
        traffic_cycles = 4000;
        fair_bound = N + 2;
        required_covers = '{"round_robin_checked"};
      end
      "reset": begin
        p_new = 400;
        reset_period = 1500;
        sink_lat = 6;
        required_covers = '{"reset_in_traffic", "multi_flit_message"};
      end
      "_aged": begin
        traffic_cycles = 0;
        sink_lat = 0;
        required_covers = '{"aged_class_granted"};
      end
      "tency": begin
        traffic_cycles = 0;
        sink_lat = 0;
        required_covers = '{"cut_through_idle"};
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  initial begin
    int drain_start;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fab_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    configure();
    $display("%s: seed %0d, 8 x 8 element, %0d VCs per class, %0d-bit flits", test_name, seed,
             VCS_PER_CLASS, FLIT_W);

    errors = 0;
    msg_count = 0;
    delivered = 0;
    lost_count = 0;
    tick = 1'b0;
    for (int p = 0; p < N; p++) begin
      in_meta[p] = '0;
      in_data[p] = '0;
      in_tag[p] = '0;
      buf_crd[p] = '0;
      buf_crd_out[p] = '0;
    end
    reset_model();
    rst_n = 1'b0;
    cyc = 0;
    repeat (3) reset_step();
    cyc = 0;
    rst_n = 1'b1;

    if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "ority") run_priority();
    if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "tency") run_latency();
    if (test_name.substr(test_name.len() - 5, test_name.len() - 1) == "_aged") run_aged();

    drain_start = -1;
    forever begin
      step();
      if (cyc >= traffic_cycles) begin
        if (drain_start < 0) drain_start = cyc;
        if (drained()) begin
          repeat (EMPTY_SLACK + 2) step();
          end_checks();
          finish_test();
        end
        if (cyc >= drain_start + DRAIN_LIMIT) begin
          fail($sformatf("watchdog: %0d flits still held_flits %0d cycles after traffic stopped",
                         held_flits, DRAIN_LIMIT));
          end_checks();
          finish_test();
        end
      end
      if (cyc >= MAX_CYCLES - 2) begin
        fail("watchdog: cycle limit reached");
        finish_test();
      end
    end
  end

endmodule
