// Unit testbench of the whole multistage fabric with its own reference model

module csw_fab_tb
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter int unsigned FLIT_W = 256
);

  localparam int P = NUM_PORTS;
  localparam int E = NUM_PORTS / 8;
  localparam int NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int MAX_CYCLES = 400000;
  localparam int MAX_ERRORS = 20;
  localparam int DRAIN_LIMIT = 20000;
  localparam int IDLE_LIMIT = 4000;
  localparam logic [15:0] ID_MARK = 16'hFAB0;

  // Egress buffer behind every output, and the shared flits requests leave
  localparam int OUT_DEPTH = EBUF_DEPTH;
  localparam int OUT_REQ_KEEP = 16;

  // Fence rules of the fabric specification: no grant decided onto a fenced
  // path from the cycle after the fence input rises (it reaches the ingress
  // a cycle later), and the empty bit within the bound once the element's
  // outputs find room
  localparam int FENCE_GRANT_DELAY = 1;
  localparam int FENCE_EMPTY_BOUND = 528;
  localparam int EMPTY_AFTER_DRAIN = 32;

  // Snoops, responses and data must not wait behind held requests
  localparam int OTHER_CLASS_BOUND = 1500;

  // Waiting bound of an aged pinned head in the first stage, from the
  // fabric specification: 8 paths, 8 inputs, a grant of the path every
  // MAX_MSG_FLITS + 1 cycles. It counts to the cycle the grant is decided,
  // the cycle before it reaches the ingress.
  localparam int AGED_PATH_BOUND = 8 * (MAX_MSG_FLITS + 1) * 9;
  // Wait of an aged pair of a middle or output element for its grant
  localparam int ELEM_AGED_PAIR_BOUND = 8 * MAX_MSG_FLITS * 9;
  localparam int BUSY_PATH = 2;
  localparam int STREAM_PATH = 3;

  typedef logic [FLIT_W-1:0] flit_t;

  class fmsg_c;
    int    id;
    int    src;
    int    dst;
    int    cls;
    int    len;
    bit    ordered;
    int    domain;
    int    domain_vc;
    int    pin;
    flit_t flit[$];
    int    born;
    int    head_since;
    int    grant;
    int    start;
    int    path;
    int    gnt_vc;
    int    sent;
    int    head_out;
    int    out_vc;
    int    got;
  endclass

  // DUT connections
  logic       clk;
  logic       rst_n;
  logic [7:0] age_limit;
  class_weight_t weights;
  logic       tick;
  logic [MAX_MIDDLE-1:0] fence;
  logic [MAX_MIDDLE-1:0] empty;
  alloc_req_t alloc_req[P][NUM_CLASSES][P];
  alloc_gnt_t alloc_gnt[P];
  fab_meta_t  in_meta  [P];
  flit_t      in_data  [P];
  fab_meta_t  out_meta [P];
  flit_t      out_data [P];
  buf_crd_t   buf_crd  [P];

  csw_fab #(
      .NUM_PORTS(NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W(FLIT_W)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .age_limit_i(age_limit),
      .tick_i(tick),
      .class_weight_i(weights),
      .fence_i(fence),
      .empty_o(empty),
      .alloc_req_i(alloc_req),
      .alloc_gnt_o(alloc_gnt),
      .alloc_gnt_voq_o(),
      .in_meta_i(in_meta),
      .in_data_i(in_data),
      .out_meta_o(out_meta),
      .out_data_o(out_data),
      .buf_crd_i(buf_crd)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs, per mille unless noted
  string test_name;
  string test_kind;
  int    seed;
  int    p_new;
  int    traffic_cycles;
  int    queue_cap;
  int    sink_lat;
  int    p_ordered;
  int    fence_period;
  bit    check_other_classes;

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
    $display("%s: %0d messages sent, %0d delivered, %0d cycles, %0d errors", test_name,
             msg_count, delivered, cyc, errors);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $fflush();
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  endtask

  // Egress-buffer credit rule: a reserve per VC that covers its longest
  // message, and a shared pool of which requests leave OUT_REQ_KEEP
  function automatic int max_len(int cls);
    return (cls == CLS_DAT) ? MAX_MSG_FLITS : 1;
  endfunction

  function automatic int reserve_of(int v);
    return max_len(v / VCS_PER_CLASS);
  endfunction

  function automatic int shared_size();
    int total = 0;
    for (int v = 0; v < NUM_VCS; v++) total += reserve_of(v);
    return OUT_DEPTH - total;
  endfunction

  // Ingress side: queue heads per (input, class, egress), and the messages
  // each input streams after their grants
  fmsg_c voq     [P][NUM_CLASSES][P][$];
  fmsg_c in_cur  [P][$];
  int    queued  [P];
  int    last_gnt[P];
  int    last_voq[P];

  // Ordering tracker of the bench: a domain with a message in the fabric
  // keeps the path of its last grant
  int    dom_live[int];
  int    dom_path[int];

  // Egress side: flits held per VC with their leave cycles, and classes
  // the egress holds back
  int    dn_res    [P][NUM_VCS];
  int    dn_charged[P][NUM_VCS];
  int    dn_shared [P];
  int    dn_leave  [P][NUM_VCS][$];
  bit    dn_hold   [P][NUM_CLASSES];

  // Messages not yet delivered, grant order per (input, class, egress,
  // path), and the open message per output
  fmsg_c by_id     [int];
  int    grant_q   [int][$];
  fmsg_c out_open  [P];
  int    last_flit;

  // Fence state per middle element
  int    fence_since [MAX_MIDDLE];
  bit    fenced_empty[MAX_MIDDLE];
  int    pairs_paths [int][int];

  // Flits delivered per egress and class
  longint out_flits  [P][NUM_CLASSES];

  function automatic int dom_key(fmsg_c m);
    return ((m.src * NUM_CLASSES + m.cls) * P + m.dst) * 16 + m.domain;
  endfunction

  function automatic int order_key(fmsg_c m);
    return ((m.src * NUM_CLASSES + m.cls) * P + m.dst) * NUM_PATHS + m.path;
  endfunction

  function automatic int middle_of(int path);
    return path % E;
  endfunction

  function automatic void reset_model();
    for (int p = 0; p < P; p++) begin
      in_cur[p].delete();
      last_gnt[p] = -2;
      last_voq[p] = -1;
      queued[p] = 0;
      out_open[p] = null;
      dn_shared[p] = shared_size();
      for (int v = 0; v < NUM_VCS; v++) begin
        dn_res[p][v] = reserve_of(v);
        dn_charged[p][v] = 0;
        dn_leave[p][v].delete();
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        dn_hold[p][c] = 1'b0;
        out_flits[p][c] = 0;
        for (int o = 0; o < P; o++) voq[p][c][o].delete();
      end
    end
    for (int m = 0; m < MAX_MIDDLE; m++) begin
      fence_since[m] = -1;
      fenced_empty[m] = 1'b0;
    end
    last_flit = 0;
  endfunction

  // New message from input i to egress o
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
    m.dst = o;
    m.cls = c;
    m.len = (len >= 0) ? len : ((c == CLS_DAT) ? 1 + urand(MAX_PAYLOAD_FLITS) : 0);
    m.ordered = (c == CLS_REQ || c == CLS_DAT) && chance(p_ordered);
    m.domain = urand(4);
    m.domain_vc = m.domain % VCS_PER_CLASS;
    m.pin = -1;
    m.born = cyc;
    m.head_since = -1;
    m.grant = -1;
    m.path = -1;
    m.sent = 0;
    m.head_out = -1;
    m.got = 0;
    h.opcode = opcode_e'(ops[urand(ops.size())]);
    h.dst_id = NODE_W'(urand(62));
    h.src_id = NODE_W'(urand(62));
    h.txn_id = TXN_W'(rnd32());
    h.addr = {rnd32(), rnd32()};
    h.len = LEN_W'(m.len);
    h.ordered = m.ordered;
    h.domain = DOMAIN_W'(m.domain);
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

  function automatic void send(fmsg_c m);
    voq[m.src][m.cls][m.dst].push_back(m);
    queued[m.src]++;
  endfunction

  // Pin of a message's domain as the ingress offers it: the domain's path
  // while it has a message in the fabric, or the path a test forces
  function automatic bit pin_of(fmsg_c m, output int path);
    int key;
    path = 0;
    if (m.pin >= 0) begin
      path = m.pin;
      return 1'b1;
    end
    if (!m.ordered) return 1'b0;
    key = dom_key(m);
    if (dom_live.exists(key) && dom_live[key] > 0) begin
      path = dom_path[key];
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Heads offered this cycle, as the ingress registers them, each with the
  // message behind it. A head granted in the last cycle is still offered in
  // the cycle its grant arrives.
  function automatic void drive_heads();
    for (int i = 0; i < P; i++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int o = 0; o < P; o++) begin
          fmsg_c m;
          int    key;
          if (voq[i][c][o].size() == 0) begin
            if (alloc_req[i][c][o].valid) alloc_req[i][c][o] = '0;
            continue;
          end
          alloc_req[i][c][o] = '0;
          m = voq[i][c][o][0];
          if (voq[i][c][o].size() > 1) begin
            fmsg_c n = voq[i][c][o][1];
            int    path;
            alloc_req[i][c][o].next_valid = 1'b1;
            alloc_req[i][c][o].next_ordered = n.ordered;
            alloc_req[i][c][o].next_vc = n.ordered ? VC_W'(n.domain_vc) : '0;
            alloc_req[i][c][o].next_len = LEN_W'(n.len);
            alloc_req[i][c][o].next_pinned = pin_of(n, path);
            alloc_req[i][c][o].next_path = PATH_W'(path);
            alloc_req[i][c][o].next_same = m.ordered && n.ordered && dom_key(m) == dom_key(n) &&
                m.pin == n.pin;
          end
          if (m.head_since < 0) m.head_since = cyc;
          alloc_req[i][c][o].valid = 1'b1;
          alloc_req[i][c][o].aged = age_limit != 0 &&
              cyc - m.head_since >= int'(age_limit) * TICK_CYCLES;
          alloc_req[i][c][o].ordered = m.ordered;
          alloc_req[i][c][o].vc = m.ordered ? VC_W'(m.domain_vc) : '0;
          alloc_req[i][c][o].len = LEN_W'(m.len);
          if (m.ordered) begin
            key = dom_key(m);
            if (dom_live.exists(key) && dom_live[key] > 0) begin
              alloc_req[i][c][o].pinned = 1'b1;
              alloc_req[i][c][o].path = PATH_W'(dom_path[key]);
            end
          end
          if (m.pin >= 0) begin
            alloc_req[i][c][o].pinned = 1'b1;
            alloc_req[i][c][o].path = PATH_W'(m.pin);
          end
        end
      end
    end
  endfunction

  // Grants arriving in this cycle, decided in the last one: pop the head and
  // stream it from this cycle if the grant is fast (three times in four),
  // else from the next. Until the next cycle's edge an earlier message may
  // still send its last flit, unless the grant is fast.
  task automatic take_grants();
    for (int i = 0; i < P; i++) begin
      alloc_gnt_t g = alloc_gnt[i];
      fmsg_c      m;
      int         c;
      int         o;
      int         mid;
      int         key;
      if (g.valid !== 1'b1) continue;
      if ($isunknown(g)) begin
        fail($sformatf("input %0d: unknown grant %p", i, g));
        continue;
      end
      c = int'(g.cls);
      o = int'(g.port);
      if (o >= P || voq[i][c][o].size() == 0) begin
        fail($sformatf("input %0d granted class %0d to egress %0d with no head there", i, c, o));
        continue;
      end
      begin
        int left = 0;
        foreach (in_cur[i][k]) left += in_cur[i][k].len + 1 - in_cur[i][k].sent;
        if (left > (g.fast ? 0 : 1)) begin
          fail($sformatf("input %0d granted (fast %0b) with %0d flits of earlier messages unsent", i,
                         g.fast, left));
          continue;
        end
      end
      m = voq[i][c][o].pop_front();
      queued[i]--;
      if (int'(g.vc) >= VCS_PER_CLASS) fail($sformatf("input %0d: grant on VC %0d beyond the build", i, g.vc));
      if (m.ordered && int'(g.vc) != m.domain_vc) begin
        fail($sformatf("ordered message %0d granted VC %0d, its domain's VC is %0d", m.id, g.vc,
                       m.domain_vc));
      end
      m.grant = cyc - 1;
      m.start = g.fast && chance(750) ? cyc : cyc + 1;
      m.path = int'(g.path);
      m.gnt_vc = int'(g.vc);
      mid = middle_of(m.path);
      begin
        int pin;
        if (pin_of(m, pin)) begin
          cover_hit("pinned_grant");
          if (m.path != pin) fail($sformatf("pinned message %0d granted path %0d, pinned to %0d", m.id, m.path, pin));
        end
      end
      if (g.fast) cover_hit("fast_grant");
      if (last_gnt[i] == cyc - 1 && last_voq[i] == c * P + o) cover_hit("second_granted");
      last_gnt[i] = cyc;
      last_voq[i] = c * P + o;
      if (fence_since[mid] >= 0 && m.grant >= fence_since[mid] + FENCE_GRANT_DELAY) begin
        fail($sformatf("message %0d granted path %0d through middle %0d, fenced since cycle %0d",
                       m.id, m.path, mid, fence_since[mid]));
      end
      if (fence != '0) cover_hit("grant_while_fenced");
      if (m.ordered) begin
        key = dom_key(m);
        if (!dom_live.exists(key)) dom_live[key] = 0;
        dom_live[key]++;
        dom_path[key] = m.path;
      end
      grant_q[order_key(m)].push_back(m.id);
      pairs_paths[m.src*P+m.dst][m.path] = 1;
      in_cur[i].push_back(m);
    end
  endtask

  // Ingress streaming, one flit per cycle from each message's start
  function automatic void drive_inputs();
    for (int i = 0; i < P; i++) begin
      fmsg_c m;
      int    k;
      in_meta[i] = '0;
      in_data[i] = rand_flit();
      if (in_cur[i].size() == 0) continue;
      m = in_cur[i][0];
      if (cyc < m.start) continue;
      k = m.sent;
      in_meta[i].valid = 1'b1;
      in_meta[i].src_port = PORT_W'(m.src);
      in_meta[i].dst_port = PORT_W'(m.dst);
      in_meta[i].cls = cls_e'(m.cls);
      in_meta[i].vc = VC_W'(m.gnt_vc);
      in_meta[i].head = (k == 0);
      in_meta[i].last = (k == m.len);
      in_data[i] = m.flit[k];
      m.sent++;
      if (m.sent > m.len) void'(in_cur[i].pop_front());
    end
  endfunction

  // Egress buffers: flits leave after a random delay unless their class is
  // held, one credit per cycle
  function automatic void drive_credits();
    for (int o = 0; o < P; o++) begin
      int cands[$];
      int v;
      buf_crd[o] = '0;
      for (v = 0; v < NUM_VCS; v++) begin
        if (dn_hold[o][v/VCS_PER_CLASS]) continue;
        if (dn_leave[o][v].size() != 0 && dn_leave[o][v][0] <= cyc) cands.push_back(v);
      end
      if (cands.size() == 0) continue;
      v = cands[urand(cands.size())];
      void'(dn_leave[o][v].pop_front());
      if (dn_charged[o][v] > 0) begin
        dn_charged[o][v]--;
        dn_shared[o]++;
      end else begin
        dn_res[o][v]++;
      end
      buf_crd[o].valid = 1'b1;
      buf_crd[o].cls = cls_e'(v / VCS_PER_CLASS);
      buf_crd[o].vc = VC_W'(v % VCS_PER_CLASS);
    end
  endfunction

  // Outputs: whole messages on consecutive cycles, on credit, in order per
  // path, with their data
  task automatic check_outputs();
    for (int o = 0; o < P; o++) begin
      fab_meta_t mt = out_meta[o];
      fmsg_c     m;
      int        v;
      int        id;
      if (mt.valid === 1'b0) begin
        if (out_open[o] != null) begin
          fail($sformatf("egress %0d: gap inside message %0d after flit %0d", o, out_open[o].id,
                         out_open[o].got));
          out_open[o] = null;
        end
        continue;
      end
      if ($isunknown(mt)) begin
        fail($sformatf("egress %0d: unknown meta %p", o, mt));
        continue;
      end
      if (int'(mt.vc) >= VCS_PER_CLASS) begin
        fail($sformatf("egress %0d: VC %0d beyond the build", o, mt.vc));
        continue;
      end
      v = int'(mt.cls) * VCS_PER_CLASS + int'(mt.vc);
      last_flit = cyc;
      out_flits[o][mt.cls]++;

      if (mt.head) begin
        int usable;
        if (out_open[o] != null) fail($sformatf("egress %0d: header inside message %0d", o, out_open[o].id));
        if (out_data[o][HDR_W+32+:16] != ID_MARK || !by_id.exists(int'(out_data[o][HDR_W+:32]))) begin
          fail($sformatf("egress %0d: header of no message sent: %h", o, out_data[o]));
          out_open[o] = null;
          continue;
        end
        id = int'(out_data[o][HDR_W+:32]);
        m = by_id[id];
        if (m.head_out >= 0) begin
          fail($sformatf("egress %0d: message %0d delivered twice", o, id));
          continue;
        end
        if (m.grant < 0) begin
          fail($sformatf("egress %0d: message %0d delivered before its grant", o, id));
          continue;
        end
        if (m.dst != o) fail($sformatf("message %0d for egress %0d left on egress %0d", id, m.dst, o));
        if (int'(mt.cls) != m.cls) fail($sformatf("message %0d of class %0d left on class %0d", id, m.cls, mt.cls));
        // Messages of one input, class and egress on one path leave in
        // grant order
        begin
          int key = order_key(m);
          if (grant_q[key][0] != id) begin
            fail($sformatf("message %0d (grant %0d) overtook message %0d from input %0d class %0d to egress %0d on path %0d",
                           id, m.grant, grant_q[key][0], m.src, m.cls, m.dst, m.path));
            for (int k = 0; k < grant_q[key].size(); k++) begin
              if (grant_q[key][k] == id) begin
                grant_q[key].delete(k);
                break;
              end
            end
          end else begin
            void'(grant_q[key].pop_front());
          end
        end
        // Room in the egress buffer for the whole message, and requests
        // leave the kept shared flits to the other classes
        usable = dn_shared[o];
        if (m.cls == CLS_REQ) usable = (usable > OUT_REQ_KEEP) ? usable - OUT_REQ_KEEP : 0;
        if (dn_res[o][v] + usable < m.len + 1) begin
          fail($sformatf("egress %0d: message %0d of class %0d, %0d flits, on VC %0d with room for %0d",
                         o, id, m.cls, m.len + 1, v, dn_res[o][v] + usable));
        end
        if (m.ordered) begin
          cover_hit("ordered_message");
          if (int'(mt.vc) != m.domain_vc) begin
            fail($sformatf("egress %0d: ordered message %0d left on VC %0d, its domain's VC is %0d",
                           o, id, mt.vc, m.domain_vc));
          end
        end
        if (check_other_classes && m.cls != CLS_REQ && !dn_hold[o][m.cls] &&
            cyc - m.born > OTHER_CLASS_BOUND) begin
          fail($sformatf("message %0d of class %0d from input %0d to egress %0d took %0d cycles while requests were held",
                         id, m.cls, m.src, o, cyc - m.born));
        end
        m.head_out = cyc;
        m.out_vc = int'(mt.vc);
        out_open[o] = m;
        if (m.len > 0) cover_hit("multi_flit_message");
      end

      m = out_open[o];
      if (m == null) begin
        fail($sformatf("egress %0d: payload flit with no open message", o));
        continue;
      end
      if (int'(mt.vc) != m.out_vc || int'(mt.cls) != m.cls) begin
        fail($sformatf("egress %0d: flit %0d of message %0d on VC %0d.%0d, header on %0d.%0d", o,
                       m.got, m.id, mt.cls, mt.vc, m.cls, m.out_vc));
      end
      if (mt.head != (m.got == 0) || mt.last != (m.got == m.len)) begin
        fail($sformatf("egress %0d: flit %0d of %0d-flit message %0d has head %0d last %0d", o,
                       m.got, m.len + 1, m.id, mt.head, mt.last));
      end
      if (int'(mt.src_port) != m.src || int'(mt.dst_port) != m.dst) begin
        fail($sformatf("egress %0d: message %0d ports %0d->%0d, sent as %0d->%0d", o, m.id,
                       mt.src_port, mt.dst_port, m.src, m.dst));
      end
      if (out_data[o] !== m.flit[m.got]) begin
        fail($sformatf("egress %0d: flit %0d of message %0d data differs", o, m.got, m.id));
      end
      if (dn_res[o][v] > 0) begin
        dn_res[o][v]--;
      end else begin
        dn_shared[o]--;
        dn_charged[o][v]++;
      end
      if (dn_shared[o] < 0) fail($sformatf("egress %0d: buffer overrun on VC %0d", o, v));
      dn_leave[o][v].push_back(cyc + 1 + (sink_lat > 0 ? urand(sink_lat + 1) : 0));
      if (dn_hold[o][m.cls]) cover_hit("flit_into_held_class");
      m.got++;
      if (m.got == m.len + 1) begin
        out_open[o] = null;
        delivered++;
        if (m.ordered) dom_live[dom_key(m)]--;
        by_id.delete(m.id);
      end
    end
  endtask

  // Fence and empty bits
  function automatic void set_fence(int mid, bit on);
    if (on && !fence[mid]) begin
      fence[mid] = 1'b1;
      fence_since[mid] = cyc;
      if (empty[mid] !== 1'b1) cover_hit("fence_with_flits_inside");
    end else if (!on && fence[mid]) begin
      fence[mid] = 1'b0;
      fence_since[mid] = -1;
      fenced_empty[mid] = 1'b0;
    end
  endfunction

  // Cycle in which the last message granted through a middle before a
  // cycle has left the fabric, or -1 while one is still inside
  function automatic int middle_drained(int mid, int granted_before);
    foreach (by_id[k]) begin
      fmsg_c x = by_id[k];
      if (x.grant >= 0 && x.grant < granted_before && middle_of(x.path) == mid && x.got <= x.len) return -1;
    end
    return cyc;
  endfunction

  function automatic void gen_traffic();
    if (cyc >= traffic_cycles) return;
    for (int i = 0; i < P; i++) begin
      if (!chance(p_new) || queued[i] >= queue_cap) continue;
      send(make_msg(i, urand(NUM_CLASSES), urand(P)));
    end
  endfunction

  function automatic bit drained();
    if (by_id.size() != 0) return 1'b0;
    for (int p = 0; p < P; p++) begin
      for (int v = 0; v < NUM_VCS; v++) if (dn_leave[p][v].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Every message delivered, every egress credit home, every middle empty
  task automatic end_checks();
    foreach (by_id[id]) begin
      fail($sformatf("message %0d from input %0d class %0d to egress %0d not delivered (granted %0d, %0d of %0d flits out)",
                     id, by_id[id].src, by_id[id].cls, by_id[id].dst, by_id[id].grant,
                     by_id[id].got, by_id[id].len + 1));
    end
    for (int p = 0; p < P; p++) begin
      if (dn_shared[p] != shared_size()) begin
        fail($sformatf("egress %0d: shared room %0d of %0d", p, dn_shared[p], shared_size()));
      end
    end
    for (int m = 0; m < E; m++) begin
      if (empty[m] !== 1'b1) fail($sformatf("middle %0d not empty after the drain", m));
    end
  endtask

  // One cycle of the bench: outputs of the last edge, then this cycle's
  // inputs, then the grants they draw
  task automatic step();
    @(negedge clk);
    check_outputs();
    gen_traffic();
    drive_heads();
    drive_credits();
    tick = (cyc % TICK_CYCLES) == 0;
    take_grants();
    drive_inputs();
    cyc++;
    if (cyc - last_flit > IDLE_LIMIT && by_id.size() != 0) begin
      bit held = 1'b0;
      for (int o = 0; o < P; o++) for (int c = 0; c < NUM_CLASSES; c++) held |= dn_hold[o][c];
      if (!held) begin
        fail($sformatf("no flit left the fabric for %0d cycles with %0d messages owed", IDLE_LIMIT,
                       by_id.size()));
        last_flit = cyc;
      end
    end
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    while (!drained() && waited < limit) begin
      step();
      waited++;
    end
    if (!drained()) fail($sformatf("not drained after %0d cycles, %0d messages owed", limit, by_id.size()));
  endtask

  // Empty bit of a fenced middle: by the bound, or soon after the last
  // message that may have entered it has left
  task automatic expect_fenced_empty(int mid);
    int from = fence_since[mid];
    int drained_at = -1;
    int deadline;
    while (drained_at < 0 && cyc < from + DRAIN_LIMIT) begin
      step();
      drained_at = middle_drained(mid, from + FENCE_GRANT_DELAY);
    end
    deadline = from + FENCE_EMPTY_BOUND;
    if (drained_at >= 0 && drained_at + EMPTY_AFTER_DRAIN > deadline) deadline = drained_at + EMPTY_AFTER_DRAIN;
    while (empty[mid] !== 1'b1 && cyc <= deadline) step();
    if (empty[mid] !== 1'b1) begin
      fail($sformatf("middle %0d fenced in cycle %0d still not empty at %0d (bound %0d)", mid,
                     from, cyc, deadline));
    end else begin
      cover_hit("fenced_middle_emptied");
    end
  endtask

  // Random traffic with fences set and cleared now and then
  task automatic run_random();
    while (cyc < traffic_cycles) begin
      step();
      if (fence_period != 0 && cyc % fence_period == fence_period / 2) begin
        int mid = urand(E);
        if (fence == '0) set_fence(mid, 1'b1);
        else for (int m = 0; m < E; m++) set_fence(m, 1'b0);
      end
      // A fenced middle that is empty stays empty
      for (int m = 0; m < E; m++) begin
        if (fence_since[m] < 0) continue;
        if (fenced_empty[m] && empty[m] !== 1'b1) begin
          fail($sformatf("fenced middle %0d lost its empty bit", m));
          fenced_empty[m] = 1'b0;
        end else if (empty[m] === 1'b1 && cyc > fence_since[m] + 2) begin
          fenced_empty[m] = 1'b1;
          cover_hit("fenced_middle_empty");
        end
      end
      if (cyc % 500 == 0) begin
        for (int o = 0; o < P; o++) for (int c = 0; c < NUM_CLASSES; c++) dn_hold[o][c] = chance(40);
      end
    end
    for (int m = 0; m < E; m++) set_fence(m, 1'b0);
    for (int o = 0; o < P; o++) for (int c = 0; c < NUM_CLASSES; c++) dn_hold[o][c] = 1'b0;
  endtask

  // Every input to every egress in every class, unfenced and with each
  // middle fenced, until every pair has taken all its paths
  task automatic run_pairs();
    int fewest;
    int lagging = 0;
    int rounds = 0;
    for (int phase = 0; phase <= E; phase++) begin
      for (int m = 0; m < E; m++) set_fence(m, phase == m + 1);
      for (int i = 0; i < P; i++) begin
        for (int o = 0; o < P; o++) begin
          for (int c = 0; c < NUM_CLASSES; c++) send(make_msg(i, c, o, c == CLS_DAT ? 1 + (i + o) % 4 : 0));
        end
      end
      wait_drained(DRAIN_LIMIT);
    end
    for (int m = 0; m < E; m++) set_fence(m, 1'b0);
    do begin
      fewest = NUM_PATHS;
      for (int i = 0; i < P; i++) begin
        for (int o = 0; o < P; o++) begin
          int n = pairs_paths.exists(i * P + o) ? pairs_paths[i*P+o].size() : 0;
          if (n < fewest) begin
            fewest = n;
            lagging = i * P + o;
          end
          // A varying number of messages per round, so that the path
          // pointers do not fall into a cycle that skips a path
          if (n < NUM_PATHS) repeat (1 + urand(6)) send(make_msg(i, urand(NUM_CLASSES), o));
        end
      end
      if (fewest < NUM_PATHS) wait_drained(DRAIN_LIMIT);
      rounds++;
    end while (fewest < NUM_PATHS && rounds < 30);
    $display("all pairs: every pair took at least %0d of its %0d paths after %0d rounds", fewest,
             NUM_PATHS, rounds);
    if (fewest < NUM_PATHS) begin
      string taken = "";
      foreach (pairs_paths[lagging][path]) taken = {taken, $sformatf(" %0d", path)};
      fail($sformatf("input %0d to egress %0d took only paths%s", lagging / P, lagging % P, taken));
    end
    else cover_hit("all_paths_taken");
  endtask

  // Each middle fenced while flits for a held egress class sit in it; new
  // traffic keeps flowing around it, and its empty bit rises once the hold
  // ends
  task automatic run_fence();
    for (int round = 0; round < E; round++) begin
      int mid = round % E;
      int target = urand(P);
      int cls = (round % 2 == 0) ? CLS_REQ : CLS_DAT;
      dn_hold[target][cls] = 1'b1;
      for (int k = 0; k < 300; k++) begin
        int i = urand(P);
        send(make_msg(i, cls, target));
        step();
      end
      set_fence(mid, 1'b1);
      repeat (200) step();
      if (empty[mid] === 1'b1) fail($sformatf("middle %0d empty while egress %0d holds class %0d", mid, target, cls));
      dn_hold[target][cls] = 1'b0;
      expect_fenced_empty(mid);
      // Nothing enters it while fenced
      repeat (100) begin
        step();
        if (empty[mid] !== 1'b1) begin
          fail($sformatf("fenced middle %0d not empty in cycle %0d", mid, cyc));
          break;
        end
      end
      set_fence(mid, 1'b0);
      wait_drained(DRAIN_LIMIT);
    end
  endtask

  // Per-class backpressure at the egress: while an egress holds requests,
  // snoops, responses and data to every egress keep moving
  task automatic run_hold();
    check_other_classes = 1'b1;
    for (int round = 0; round < 2; round++) begin
      int target = urand(P);
      dn_hold[target][CLS_REQ] = 1'b1;
      repeat (1200) begin
        int i = urand(P);
        if (queued[i] < queue_cap && chance(300)) send(make_msg(i, CLS_REQ, target));
        step();
      end
      cover_hit("requests_held");
      dn_hold[target][CLS_REQ] = 1'b0;
      repeat (200) step();
    end
    check_other_classes = 1'b0;
  endtask

  // An aged ordered request of input 0 pinned to one path, while inputs 1
  // and 2 keep that path busy with 5-flit messages and input 0 streams
  // 5-flit messages on another path. Every start offset of input 0's stream
  // is tried, so that some round runs its grants out of step with the
  // path's. The request must be granted within the bound from the cycle it
  // turns aged.
  function automatic fmsg_c pinned_msg(int i, int c, int o, int path, int len);
    fmsg_c m = make_msg(i, c, o, len);
    m.pin = path;
    return m;
  endfunction

  task automatic run_busy();
    // The paths take data far ahead of requests by the class order, and the
    // requests age after 2 ticks, so they are granted as aged heads
    weights = CSR_CTRL_RESET.class_weight;
    weights[CLS_DAT] = 8'd255;
    weights[CLS_REQ] = 8'd1;
    age_limit = 8'd2;
    for (int offset = 0; offset <= MAX_MSG_FLITS; offset++) begin
      fmsg_c target = null;
      int    start = cyc;
      int    aged_at = -1;
      bit    feed = 1'b1;
      bit    late = 1'b0;
      while (feed || target.grant < 0) begin
        if (feed) begin
          if (voq[1][CLS_DAT][8].size() < 2) send(pinned_msg(1, CLS_DAT, 8, BUSY_PATH, MAX_PAYLOAD_FLITS));
          if (voq[2][CLS_DAT][9].size() < 2) send(pinned_msg(2, CLS_DAT, 9, BUSY_PATH, MAX_PAYLOAD_FLITS));
          if (cyc - start >= offset && voq[0][CLS_DAT][10].size() < 2) begin
            send(pinned_msg(0, CLS_DAT, 10, STREAM_PATH, MAX_PAYLOAD_FLITS));
          end
          if (target == null && cyc - start == 40) begin
            target = pinned_msg(0, CLS_REQ, 11, BUSY_PATH, 0);
            target.ordered = 1'b1;
            send(target);
          end
        end
        step();
        if (target == null) continue;
        if (aged_at < 0 && target.head_since >= 0) aged_at = target.head_since + int'(age_limit) * TICK_CYCLES;
        if (target.grant >= 0 && feed) begin
          $display("busy offset %0d: aged request granted %0d cycles after it turned aged", offset,
                   target.grant - aged_at);
          if (target.grant >= aged_at) cover_hit("aged_pinned_granted");
          repeat (20) step();
          feed = 1'b0;
        end else if (target.grant < 0 && aged_at >= 0 && cyc - 1 - aged_at > AGED_PATH_BOUND && !late) begin
          fail($sformatf("busy offset %0d: aged request pinned to path %0d not granted %0d cycles after it turned aged",
                         offset, BUSY_PATH, cyc - aged_at));
          late = 1'b1;
          feed = 1'b0;
        end
        if (cyc - start > DRAIN_LIMIT) begin
          fail($sformatf("busy offset %0d: aged request not granted after %0d cycles", offset, DRAIN_LIMIT));
          break;
        end
      end
      wait_drained(DRAIN_LIMIT);
    end
    run_busy_shared();
    weights = CSR_CTRL_RESET.class_weight;
    age_limit = 8'h10;
  endtask

  // Four inputs each stream 5-flit messages on a path of their own and hold
  // an aged request pinned to path 2, which inputs 4 and 5 keep busy, so
  // that several reservations meet on one path. Every request must be
  // granted within the bound from the cycle it turns aged.
  task automatic run_busy_shared();
    localparam int NumAged = 4;
    fmsg_c target[NumAged];
    int    aged_at[NumAged];
    bit    late[NumAged];
    int    start = cyc;
    bit    feed = 1'b1;
    int    done;
    for (int k = 0; k < NumAged; k++) begin
      target[k] = null;
      aged_at[k] = -1;
      late[k] = 1'b0;
    end
    do begin
      if (feed) begin
        for (int i = 4; i < 6; i++) begin
          if (voq[i][CLS_DAT][8+i].size() < 2) send(pinned_msg(i, CLS_DAT, 8 + i, BUSY_PATH, MAX_PAYLOAD_FLITS));
        end
        for (int k = 0; k < NumAged; k++) begin
          if (cyc - start >= k && voq[k][CLS_DAT][8+k].size() < 2) begin
            send(pinned_msg(k, CLS_DAT, 8 + k, STREAM_PATH + k, MAX_PAYLOAD_FLITS));
          end
          if (target[k] == null && cyc - start == 40) begin
            target[k] = pinned_msg(k, CLS_REQ, 12 + k, BUSY_PATH, 0);
            target[k].ordered = 1'b1;
            send(target[k]);
          end
        end
      end
      step();
      done = 0;
      for (int k = 0; k < NumAged; k++) begin
        if (target[k] == null) continue;
        if (aged_at[k] < 0 && target[k].head_since >= 0) begin
          aged_at[k] = target[k].head_since + int'(age_limit) * TICK_CYCLES;
        end
        if (target[k].grant >= 0) begin
          done++;
        end else if (aged_at[k] >= 0 && cyc - 1 - aged_at[k] > AGED_PATH_BOUND && !late[k]) begin
          fail($sformatf("busy shared: aged request of input %0d pinned to path %0d not granted %0d cycles after it turned aged",
                         k, BUSY_PATH, cyc - aged_at[k]));
          late[k] = 1'b1;
        end
      end
      if (done == NumAged && feed) begin
        for (int k = 0; k < NumAged; k++) begin
          $display("busy shared: aged request of input %0d granted %0d cycles after it turned aged", k,
                   target[k].grant - aged_at[k]);
          if (target[k].grant >= aged_at[k]) cover_hit("aged_shared_granted");
        end
        repeat (20) step();
        feed = 1'b0;
      end
      if (cyc - start > AGED_PATH_BOUND + 2000) feed = 1'b0;
    end while ((feed || done < NumAged) && cyc - start <= DRAIN_LIMIT);
    if (done < NumAged) fail($sformatf("busy shared: %0d aged requests not granted", NumAged - done));
    wait_drained(DRAIN_LIMIT);
  endtask

  // An aged unordered request of input 0 to egress 8 that no path lets in.
  // Egress 8 holds its requests while input 1 fills the request queue for
  // egress 8 behind path 3 to its cap, so the request has room on every
  // path but 3. Input 0 then streams 5-flit messages on path 3, and inputs 1
  // to 7 each stream 5-flit messages on one of the other seven paths. Every
  // start offset of input 0's stream is tried, so that in some rounds input
  // 0 is free only while the other paths are busy. The request must be
  // granted within the bound from the cycle it turns aged.
  task automatic run_unpinned();
    localparam int HeldPort = 8;
    localparam int SettleCycles = 100;
    fmsg_c fill[$];
    int    filled = 0;
    int    last_move = cyc;
    dn_hold[HeldPort][CLS_REQ] = 1'b1;
    while (cyc - last_move < SettleCycles) begin
      int granted = 0;
      if (voq[1][CLS_REQ][HeldPort].size() < 2) begin
        fill.push_back(pinned_msg(1, CLS_REQ, HeldPort, STREAM_PATH, 0));
        send(fill[$]);
      end
      step();
      foreach (fill[k]) if (fill[k].grant >= 0) granted++;
      if (granted != filled) begin
        filled = granted;
        last_move = cyc;
      end
      if (cyc > DRAIN_LIMIT) begin
        fail("unpinned: the request queue behind path 3 never reached its cap");
        break;
      end
    end
    // The fillers that found the queue at its cap are taken back, as an
    // ingress discards a head
    foreach (voq[1][CLS_REQ][HeldPort][k]) begin
      by_id.delete(voq[1][CLS_REQ][HeldPort][k].id);
      queued[1]--;
    end
    voq[1][CLS_REQ][HeldPort].delete();
    $display("unpinned: %0d requests for egress %0d sent on path %0d before its cap", filled,
             HeldPort, STREAM_PATH);

    for (int offset = 0; offset <= MAX_MSG_FLITS; offset++) begin
      fmsg_c target = null;
      int    start = cyc;
      int    aged_at = -1;
      bit    feed = 1'b1;
      bit    late = 1'b0;
      while (feed || target.grant < 0) begin
        if (feed) begin
          for (int i = 1; i < 8; i++) begin
            int path = (i <= STREAM_PATH) ? i - 1 : i;
            int port = (i == 7) ? 1 : 9 + i;
            if (voq[i][CLS_DAT][port].size() < 2) send(pinned_msg(i, CLS_DAT, port, path, MAX_PAYLOAD_FLITS));
          end
          if (cyc - start >= offset && voq[0][CLS_DAT][9].size() < 2) begin
            send(pinned_msg(0, CLS_DAT, 9, STREAM_PATH, MAX_PAYLOAD_FLITS));
          end
          if (target == null && cyc - start == 40) begin
            if (dut.g_first[0].u_first.queue_open[STREAM_PATH][CLS_REQ][HeldPort] !== 1'b0) begin
              fail($sformatf("unpinned offset %0d: the request queue for egress %0d behind path %0d is below its cap",
                             offset, HeldPort, STREAM_PATH));
            end
            target = make_msg(0, CLS_REQ, HeldPort, 0);
            target.ordered = 1'b0;
            send(target);
          end
        end
        step();
        if (target == null) continue;
        if (aged_at < 0 && target.head_since >= 0) aged_at = target.head_since + int'(age_limit) * TICK_CYCLES;
        if (target.grant >= 0 && feed) begin
          $display("unpinned offset %0d: aged request granted path %0d, %0d cycles after it turned aged",
                   offset, target.path, target.grant - aged_at);
          if (target.grant >= aged_at) cover_hit("aged_unpinned_granted");
          repeat (20) step();
          feed = 1'b0;
        end else if (target.grant < 0 && aged_at >= 0 && cyc - 1 - aged_at > AGED_PATH_BOUND && !late) begin
          fail($sformatf("unpinned offset %0d: aged unpinned request not granted %0d cycles after it turned aged",
                         offset, cyc - aged_at));
          late = 1'b1;
          feed = 1'b0;
        end
        if (cyc - start > DRAIN_LIMIT) begin
          fail($sformatf("unpinned offset %0d: aged request not granted after %0d cycles", offset, DRAIN_LIMIT));
          break;
        end
      end
      // Let the streams drain while the fillers stay held
      repeat (200) step();
    end
    dn_hold[HeldPort][CLS_REQ] = 1'b0;
  endtask

  // Every port but two floods egress 4 with single-flit responses (odd
  // ports) and data of one payload flit (even ports), and port 5 sends one
  // snoop, later one request, to the same egress. Each must leave stage
  // three while the flood goes on. The elements' bounds need room whenever
  // an output is free, which the flood's port cap takes away, so the limit
  // is the sum of the stages' bounds for aged heads with each stage's age
  // limit on top, two ticks in stage one and two element ticks of NUM_PATHS
  // ticks in each element.
  task automatic run_flood();
    localparam int Egress = 4;
    localparam int Lone = 5;
    localparam int FloodLimit = 4 * AGED_PATH_BOUND + 4 * 8 * ELEM_AGED_PAIR_BOUND +
        4 * ELEM_AGED_PAIR_BOUND + 2 * TICK_CYCLES + 2 * 2 * NUM_PATHS * TICK_CYCLES;
    int    lone_cls[2] = '{CLS_SNP, CLS_REQ};
    fmsg_c lone;
    int    sent_at;
    age_limit = 8'd1;
    repeat (300) begin
      flood_feed(Egress, Lone);
      step();
    end
    foreach (lone_cls[k]) begin
      lone = make_msg(Lone, lone_cls[k], Egress, 0);
      send(lone);
      sent_at = cyc;
      while (lone.head_out < 0 && cyc - sent_at <= FloodLimit) begin
        flood_feed(Egress, Lone);
        step();
      end
      if (lone.head_out < 0) begin
        fail($sformatf("flood: class %0d message of port %0d not at egress %0d %0d cycles after it was sent",
                       lone_cls[k], Lone, Egress, cyc - sent_at));
      end else begin
        $display("flood: class %0d message of port %0d left for egress %0d %0d cycles after it was sent (limit %0d)",
                 lone_cls[k], Lone, Egress, lone.head_out - sent_at, FloodLimit);
        cover_hit("flood_lone_delivered");
      end
      repeat (100) begin
        flood_feed(Egress, Lone);
        step();
      end
    end
  endtask

  function automatic void flood_feed(int egress, int lone);
    for (int i = 0; i < P; i++) begin
      int c = (i % 2 == 1) ? CLS_RSP : CLS_DAT;
      if (i == egress || i == lone || voq[i][c][egress].size() >= 2) continue;
      send(make_msg(i, c, egress, c == CLS_DAT ? 1 : 0));
    end
  endfunction

  // Class shares of one congested egress. Each source is an input that keeps
  // eight messages of one class waiting for egress 8, and the sinks return
  // every credit at once. Over 2,000 cycles, or 100 times the largest weight
  // of the classes present if that is longer, that start 300 cycles after
  // the sources start, each class must take its weight over the sum of the
  // weights of the classes present (0 counting as 1) of the egress's flits,
  // within 2 points (interface specification, Egress arbitration).
  localparam int WeightEgress = 8;
  localparam int WeightSettle = 300;
  localparam int WeightWindow = 2000;
  localparam int WeightQueue = 8;
  localparam real WeightTolerance = 2.0;

  typedef struct {
    int port;
    int cls;
    bit long_data;
    int pin;
  } weight_source_t;

  weight_source_t weight_sources[$];
  int weight_egress = WeightEgress;

  function automatic void weight_feed();
    foreach (weight_sources[k]) begin
      int i = weight_sources[k].port;
      int c = weight_sources[k].cls;
      while (voq[i][c][weight_egress].size() < WeightQueue) begin
        fmsg_c m;
        int    len = 0;
        if (c == CLS_DAT) len = weight_sources[k].long_data ? 1 + urand(MAX_PAYLOAD_FLITS) : 1;
        m = make_msg(i, c, weight_egress, len);
        m.pin = weight_sources[k].pin;
        send(m);
      end
    end
  endfunction

  // Sources are "port:class" words. The classes are r (request), R (request
  // held to one path, as an ordered domain in flight is), s, p (response), d
  // (data with one payload flit) and D (data with 1 to 4).
  function automatic void parse_sources(string sources);
    weight_sources.delete();
    for (int k = 0; k < sources.len(); k++) begin
      weight_source_t src;
      int port = 0;
      if (sources[k] == " ") continue;
      while (sources[k] >= "0" && sources[k] <= "9") begin
        port = port * 10 + (sources[k] - "0");
        k++;
      end
      k++;
      src.port = port;
      src.long_data = sources[k] == "D";
      src.pin = (sources[k] == "R") ? STREAM_PATH : -1;
      case (sources[k])
        "r", "R": src.cls = CLS_REQ;
        "s": src.cls = CLS_SNP;
        "p": src.cls = CLS_RSP;
        default: src.cls = CLS_DAT;
      endcase
      weight_sources.push_back(src);
    end
  endfunction

  task automatic weight_case(logic [31:0] setting, string sources, int egress = WeightEgress);
    longint start[NUM_CLASSES];
    longint count[NUM_CLASSES];
    longint total = 0;
    int     weight[NUM_CLASSES];
    int     sum = 0;
    int     window = WeightWindow;
    bit     present[NUM_CLASSES];
    string  line = "";
    weight_egress = egress;
    parse_sources(sources);
    present = '{default: 1'b0};
    foreach (weight_sources[k]) present[weight_sources[k].cls] = 1'b1;
    for (int c = 0; c < NUM_CLASSES; c++) begin
      weight[c] = (setting[8*c+:8] == 8'd0) ? 1 : int'(setting[8*c+:8]);
      if (present[c] && 100 * weight[c] > window) window = 100 * weight[c];
    end
    weights = class_weight_t'(setting);
    repeat (WeightSettle) begin
      weight_feed();
      step();
    end
    for (int c = 0; c < NUM_CLASSES; c++) start[c] = out_flits[weight_egress][c];
    repeat (window) begin
      weight_feed();
      step();
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      count[c] = out_flits[weight_egress][c] - start[c];
      total += count[c];
      if (present[c]) sum += weight[c];
    end
    for (int c = 0; c < NUM_CLASSES; c++) begin
      real share = (total == 0) ? 0.0 : 100.0 * real'(count[c]) / real'(total);
      real want = present[c] ? 100.0 * real'(weight[c]) / real'(sum) : 0.0;
      real off = (share > want) ? share - want : want - share;
      line = {line, $sformatf(" %0.1f%% (%0.1f%%)", share, want)};
      if (off > WeightTolerance) begin
        fail($sformatf("CLASS_WEIGHT %08h, sources %s: class %0d took %0.1f%% of %0d flits on egress %0d, expected %0.1f%%",
                       setting, sources, c, share, total, weight_egress, want));
      end
    end
    $display("weights %08h, sources %s, egress %0d: %0d flits in %0d cycles, share (expected) by class%s",
             setting, sources, weight_egress, total, window, line);
    if (total != 0) cover_hit("weights_measured");
    weight_sources.delete();
    wait_drained(DRAIN_LIMIT);
  endtask

  // The sources of one class on one first-stage element, one input each,
  // with the weight of 8 on each class in turn, then the same with the
  // request held to one path, the heavy class carried by another element or
  // by two inputs, and mixes of one to three inputs a class with random
  // weights
  task automatic run_weights();
    logic [31:0] rotations[4] = '{32'h00010108, 32'h00010801, 32'h00080101, 32'h08010101};
    if (P == 32) begin
      run_weights32();
      return;
    end
    foreach (rotations[k]) weight_case(rotations[k], "9:r 10:s 11:p 12:d");
    weight_case(32'h01010101, "9:r 10:s 11:p 12:d");
    weight_case(32'h04030201, "9:r 10:s 11:p 12:d");
    weight_case(32'h00010108, "9:R 10:s 11:p 12:d");
    weight_case(32'h00010108, "9:R 10:s 11:p 12:D");
    weight_case(32'h00010108, "0:r 13:s 14:p 15:d");
    weight_case(32'h00010108, "9:r 10:r 11:s 12:p 13:d");
    weight_case(32'h07030105, "9:r 10:r 11:s 12:p 13:p 14:D");
    weight_case(32'h00070705, "9:r 10:r 11:r 12:s 13:p 14:D");
    weight_case(32'h01080105, "1:r 9:s 10:s 11:s 12:p 13:D 14:D");
    for (int run = 0; run < 3; run++) begin
      int          ports[$];
      string       sources = "";
      string       letters = "rspD";
      logic [31:0] setting;
      for (int p = 0; p < P; p++) if (p != WeightEgress) ports.push_back(p);
      ports.shuffle();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        setting[8*c+:8] = 8'(urand(9));
        repeat (1 + urand(3)) sources = {sources, $sformatf("%0d:%s ", ports.pop_front(), letters.substr(c, c))};
      end
      weight_case(setting, sources);
    end
    weights = CSR_CTRL_RESET.class_weight;
  endtask

  // At 32 ports, two random settings of the top level that missed in the
  // pooling build, the first again with every class on a first-stage
  // element of its own, two of the cases above laid out the same way, and
  // one random mix
  task automatic run_weights32();
    weight_case(32'h08010004, "0:r 27:s 23:s 22:p 11:p 17:D", 24);
    weight_case(32'h06060208, "10:r 29:r 20:r 13:s 3:p 11:p 26:p 28:D 1:D 9:D", 2);
    weight_case(32'h08010004, "0:r 8:s 16:p 24:D", 31);
    weight_case(32'h00010108, "1:r 9:s 17:p 25:d", 12);
    weight_case(32'h00010801, "1:r 9:s 17:p 25:d", 12);
    for (int run = 0; run < 1; run++) begin
      int          ports[$];
      string       sources = "";
      string       letters = "rspD";
      logic [31:0] setting;
      int          egress = urand(P);
      for (int p = 0; p < P; p++) if (p != egress) ports.push_back(p);
      ports.shuffle();
      for (int c = 0; c < NUM_CLASSES; c++) begin
        setting[8*c+:8] = 8'(urand(9));
        repeat (1 + urand(3)) sources = {sources, $sformatf("%0d:%s ", ports.pop_front(), letters.substr(c, c))};
      end
      weight_case(setting, sources, egress);
    end
    weights = CSR_CTRL_RESET.class_weight;
  endtask

  // Heavy weights with the reset AGE_LIMIT, so that a class waits through
  // the turns of the others for longer than the limit and is granted at the
  // aged level between its own turns. The test takes 160 for requests,
  // snoops and responses and 1 for data, and +weights= gives other settings
  // (eight hex digits each, separated by commas) from the same sources.
  task automatic run_weights_aged();
    logic [31:0] setting;
    string       list;
    if (!$value$plusargs("weights=%s", list)) list = "01a0a0a0";
    for (int k = 0; k + 8 <= list.len(); k += 9) begin
      setting = list.substr(k, k + 7).atohex();
      weight_case(setting, "9:r 10:s 11:p 12:d");
    end
    weights = CSR_CTRL_RESET.class_weight;
  endtask

  task automatic configure();
    p_new = 200;
    traffic_cycles = 0;
    queue_cap = 24;
    sink_lat = 3;
    p_ordered = 300;
    fence_period = 0;
    check_other_classes = 1'b0;
    age_limit = 8'h10;
    weights = CSR_CTRL_RESET.class_weight;
    test_kind = test_name;
    for (int k = 0; k < test_name.len(); k++) begin
      if (test_name[k] == "_") begin
        test_kind = test_name.substr(k + 1, test_name.len() - 1);
        break;
      end
    end
    case (test_kind)
      "random": begin
        traffic_cycles = 4000;
        p_new = 350;
        fence_period = 500;
        required_covers = '{"multi_flit_message", "ordered_message", "pinned_grant",
                           "grant_while_fenced", "fenced_middle_empty", "flit_into_held_class",
                           "fast_grant", "second_granted"};
      end
      "pairs": begin
        p_ordered = 0;
        required_covers = '{"all_paths_taken", "multi_flit_message", "grant_while_fenced"};
      end
      "fence": begin
        p_ordered = 500;
        sink_lat = 1;
        required_covers = '{"fence_with_flits_inside", "fenced_middle_emptied", "pinned_grant"};
      end
      "busy": begin
        p_ordered = 0;
        sink_lat = 1;
        required_covers = '{"aged_pinned_granted", "aged_shared_granted", "pinned_grant",
                           "multi_flit_message"};
      end
      "unpinned": begin
        p_ordered = 0;
        sink_lat = 1;
        required_covers = '{"aged_unpinned_granted", "pinned_grant", "multi_flit_message"};
      end
      "flood": begin
        p_ordered = 0;
        sink_lat = 0;
        required_covers = '{"flood_lone_delivered"};
      end
      "weights", "weights_aged": begin
        p_ordered = 0;
        sink_lat = 0;
        required_covers = '{"weights_measured"};
      end
      "hold": begin
        traffic_cycles = 2800;
        p_new = 150;
        sink_lat = 1;
        required_covers = '{"requests_held", "flit_into_held_class"};
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "fab16_random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    configure();
    $display("%s: seed %0d, %0d ports, %0d middle elements, %0d VCs per class, %0d-bit flits",
             test_name, seed, P, E, VCS_PER_CLASS, FLIT_W);

    errors = 0;
    msg_count = 0;
    delivered = 0;
    tick = 1'b0;
    fence = '0;
    for (int p = 0; p < P; p++) begin
      in_meta[p] = '0;
      in_data[p] = '0;
      buf_crd[p] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) for (int o = 0; o < P; o++) alloc_req[p][c][o] = '0;
    end
    reset_model();
    rst_n = 1'b0;
    cyc = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    case (test_kind)
      "random": run_random();
      "pairs":  run_pairs();
      "fence":  run_fence();
      "hold":   run_hold();
      "busy":   run_busy();
      "unpinned": run_unpinned();
      "flood":  run_flood();
      "weights": run_weights();
      "weights_aged": run_weights_aged();
      default:  ;
    endcase
    while (cyc < traffic_cycles) step();
    wait_drained(DRAIN_LIMIT);
    repeat (EMPTY_AFTER_DRAIN) step();
    end_checks();
    finish_test();
  end

  initial begin
    #(longint'(MAX_CYCLES) * 10);
    fail("watchdog: cycle limit reached");
    finish_test();
  end

endmodule
