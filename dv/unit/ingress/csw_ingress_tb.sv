// Unit testbench of csw_ingress with its own reference model

module csw_ingress_tb
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 512,
    parameter int unsigned PORT_ID = 5,
    parameter bit FILTER = 1'b1
);

  localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int GEN_CREDITS = IBUF_DEPTH - NUM_VCS - PROT_CREDITS;
  localparam int unsigned LINE_FLITS = LINE_BITS / FLIT_W;
  localparam int unsigned NUM_VOQS = NUM_CLASSES * NUM_PORTS;
  localparam int MAX_CYCLES = 400000;
  localparam int MAX_ERRORS = 20;
  localparam int DRAIN_LIMIT = 20000;

  typedef logic [FLIT_W-1:0] flit_t;

  // Receive state of one rx VC
  typedef enum int {
    VC_IDLE,
    VC_RECV,
    VC_DROP
  } vc_state_e;

  // Error-queue lists
  localparam int LIST_RX = 0;
  localparam int LIST_TIMEOUT = 1;

  class msg_c;
    int id;
    int gvc;
    cls_e cls;
    hdr_t hdr;
    flit_t flit[$];
    pool_e pool[$];
    int egress;
    bit ordered;
    logic [VC_W-1:0] vc;
    int vis;
    bit need_event;
    bit need_resp;
    gen_msg_t resp;
    int resp_earliest;
    int resp_group;
    int early_freed;
    int presented_at;
    int okey;
    bit waiting;
    int op_kind;
    int op_slot;
    bit op_gen;
    int op_taken_at;
    int read_at;
    int release_at;
    int op_at;
  endclass

  class tx_flit_c;
    flit_t data;
    side_t side;
    bit try_nocredit;
  endclass

  class flex_evt_c;
    err_e etype;
    hdr_t hdr;
    int earliest;
    msg_c msg;
  endclass

  class fab_exp_c;
    msg_c msg;
    int k;
    logic [VC_W-1:0] vc;
  endclass

  // DUT connections
  logic clk;
  logic rst_n;
  logic link_up;
  logic rx_valid;
  flit_t rx_data;
  side_t rx_side;
  logic rx_crd_valid;
  crd_t rx_crd;
  route_entry_t route_table[ROUTE_ENTRIES];
  logic route_we;
  logic [NODE_W-1:0] route_index;
  route_entry_t route_entry;
  logic [5:0] egr_credit[NUM_PORTS][NUM_CLASSES];
  csr_ctrl_t csr;
  logic tick;
  alloc_req_t alloc_req[NUM_CLASSES][NUM_PORTS];
  alloc_gnt_t alloc_gnt;
  logic alloc_gnt_voq[NUM_CLASSES][NUM_PORTS];
  depart_t depart[NUM_PORTS];
  fab_meta_t fab_meta;
  flit_t fab_data;
  gen_msg_t turn_msg;
  logic turn_ready;
  err_evt_t err;
  logic rx_flit;
  coh_op_t coh_op;
  logic coh_op_ready;
  coh_op_t coh_lkp[NUM_SLICES];
  logic [NUM_SLICES-1:0] coh_lkp_ready;
  coh_rel_t coh_rel;

  // The allocator sends the granted queue one-hot beside the grant
  always_comb begin
    for (int c = 0; c < NUM_CLASSES; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        alloc_gnt_voq[c][p] = alloc_gnt.valid && alloc_gnt.cls == cls_e'(c) &&
            alloc_gnt.port == PORT_W'(p);
      end
    end
  end

  csw_ingress #(
      .NUM_PORTS(NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W(FLIT_W),
      .PORT_ID(PORT_ID),
      .FILTER(FILTER)
  ) dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .rst_pin_ni(rst_n),
      .link_up_i(link_up),
      .rx_valid_i(rx_valid),
      .rx_data_i(rx_data),
      .rx_side_i(rx_side),
      .rx_crd_valid_o(rx_crd_valid),
      .rx_crd_o(rx_crd),
      .route_we_i(route_we),
      .route_index_i(route_index),
      .route_entry_i(route_entry),
      .egr_credit_i(egr_credit),
      .csr_i(csr),
      .tick_i(tick),
      .alloc_req_o(alloc_req),
      .alloc_gnt_i(alloc_gnt),
      .alloc_gnt_voq_i(alloc_gnt_voq),
      .depart_i(depart),
      .fab_meta_o(fab_meta),
      .fab_data_o(fab_data),
      .turn_msg_o(turn_msg),
      .turn_ready_i(turn_ready),
      .err_o(err),
      .rx_flit_o(rx_flit),
      .coh_op_o(coh_op),
      .coh_op_ready_i(coh_op_ready),
      .coh_lkp_o(coh_lkp),
      .coh_lkp_ready_i(coh_lkp_ready),
      .coh_rel_i(coh_rel)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test knobs, per mille unless noted
  string test_name;
  int seed;
  int p_send;
  int p_new_msg;
  int p_grant;
  int p_turn_ready;
  int p_err;
  int p_nocredit;
  int p_badvc;
  int p_poison;
  int p_route_change;
  int grant_phase;
  int depart_delay;
  int link_toggle;
  int p_ordered;
  int ord_domains;
  int ord_dst[$];
  int frozen_routes;
  int reset_at;
  int traffic_cycles;
  int age_limit;
  int head_timeout;
  int dst_count;
  bit reg_grant;
  int p_second;
  int p_other_busy;
  int p_tmo_grant;
  string required_covers[$];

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
    flit_t f;
    for (int i = 0; i < FLIT_W / 32; i++) f[i*32+:32] = rnd32();
    return f;
  endfunction

  // Checking and reporting
  int cyc;
  int errors;
  int msg_count;
  int cover_count[string];
  bit trace;

  task automatic fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s cycle %0d: %s", test_name, cyc, text);
    if (errors == MAX_ERRORS) begin
      $display("ERROR %s: error limit reached", test_name);
      finish_test();
    end
  endtask

  // Repeated disagreements of one kind: the first is an error, the rest are counted
  int deviation_count[string];

  task automatic deviation(string name, string text);
    if (!deviation_count.exists(name)) begin
      deviation_count[name] = 0;
      fail({text, " [", name, "]"});
    end
    deviation_count[name]++;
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
    foreach (deviation_count[name]) $display("deviation %s %0d", name, deviation_count[name]);
    $display("%s: %0d messages, %0d cycles, %0d errors", test_name, msg_count, cyc, errors);
    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $fflush();
    if (errors != 0) $fatal(1, "test failed");
    $finish;
  endtask

  // Model state: timing history
  bit link_hist[MAX_CYCLES+8];
  int tick_cum[MAX_CYCLES+8];
  int sent_v[MAX_CYCLES+8];
  int voq_total_at[MAX_CYCLES+8];
  bit fab_due_at[MAX_CYCLES+8];
  pool_e sent_p[MAX_CYCLES+8];

  function automatic int ticks_between(int first, int last);
    if (first < 0) first = 0;
    if (last < first) return 0;
    return tick_cum[last] - (first > 0 ? tick_cum[first-1] : 0);
  endfunction

  // Model state: credits
  int held_ded[NUM_VCS];
  int held_prot;
  int held_gen;
  int charged[NUM_VCS][3];
  int owed_ded[NUM_VCS];
  int owed_prot;
  int owed_gen;
  int pend_ready[NUM_VCS];
  int pend_free_v[$];
  int pend_free_at[$];
  int uncertain[NUM_VCS];
  int locked[NUM_VCS];
  crd_t just_returned;
  bit just_returned_valid;

  // Model state: receive side
  vc_state_e vc_state[NUM_VCS];
  msg_c vc_msg[NUM_VCS];
  int vc_k[NUM_VCS];
  int stored_flits;

  // Model state: queues
  msg_c voq[NUM_VOQS][$];
  int head_may[NUM_VOQS];
  int head_exact[NUM_VOQS];
  int head_lo_start[NUM_VOQS];
  int head_hi_start[NUM_VOQS];
  int gate_may[NUM_VOQS];
  int gate_exact[NUM_VOQS];
  bit amb_timeout[NUM_VOQS];
  int amb_tick[NUM_VOQS];
  int amb_count;
  int input_free_at;

  // Registered allocator stand-in. A grant is decided on the offers of one
  // cycle and reaches the unit in the next.
  alloc_gnt_t gnt_next;
  msg_c gnt_next_msg;
  msg_c gnt_arriving_msg;
  int last_grant_at;
  int last_grant_len;
  int other_until[NUM_PORTS];
  bit other_now[NUM_PORTS];
  bit other_before[NUM_PORTS];
  int decided_q;

  // A fast grant may leave in its own cycle or in the next one
  msg_c fast_msg;
  logic [VC_W-1:0] fast_vc;
  int fast_at;

  // Model state: expected outputs
  err_evt_t exact_evt[int];
  bit rx_flit_exp[int];
  fab_exp_c fab_exp[int];
  flex_evt_c flex_q[$];
  msg_c resp_q[2][$];
  gen_msg_t prev_turn;
  bit prev_turn_ready;

  // Sender state
  tx_flit_c send_q[NUM_VCS][$];
  bit send_busy[NUM_VCS];
  int grant_phase_count;
  bit grant_stall;
  int link_change_at;
  bit link_target;
  bit in_reset;
  int reset_release_at;
  int link_up_at;
  // Table entries still to be written into the unit's copy after a reset
  int reload_left;
  int reset_start;
  int cut_pool[NUM_VCS][3];

  // Model state: ordering tracker. Count changes carry the cycle from which
  // the tracker sees them.
  localparam int ORDER_PER_CLASS_M = 4;
  int dom_port[int];
  int dom_path[int];
  int dom_count[int];
  int dom_granted[int];
  int dom_ev_key[$];
  int dom_ev_at[$];
  int dom_ev_count[$];
  int dom_ev_granted[$];
  msg_c wait_list[2][$];
  int wait_from[2][$];
  bit wait_prio;
  bit held_snap[int];
  bit wait_busy_snap[2];
  bit rx_job_now;
  bit traffic_now;
  msg_c rx_pushed;
  // Planned departures, keyed by cycle * MAX_PORTS + egress
  depart_t depart_plan[longint];

  // Model state: slice operations (filter builds)
  msg_c op_other_q[$];
  msg_c op_lookup_q[$];
  msg_c held_msgs[$];
  msg_c link_due[int];
  int held_ev_key[$];
  int held_ev_at[$];
  bit held_ev_val[$];
  coh_op_t prev_op;
  bit prev_op_ready;
  coh_op_t prev_lkp[NUM_SLICES];
  bit prev_lkp_ready[NUM_SLICES];
  bit lookup_stall;
  int stall_slice;
  int p_op_ready;
  int release_delay;
  int other_taken_at;
  bit slot_gen[IBUF_DEPTH];

  // Operation of a well-formed header, or -1
  function automatic int cop_of(hdr_t hdr);
    if (!FILTER) return -1;
    if (hdr.opcode == OP_RD_SHARED || hdr.opcode == OP_RD_OWN) return int'(COP_LOOKUP);
    if (hdr.dst_id == NODE_BCAST &&
        (hdr.opcode == OP_SNP_SHARED || hdr.opcode == OP_SNP_INV || hdr.opcode == OP_SNP_CUR))
      return int'(COP_SNOOP);
    if (hdr.mcast && (hdr.opcode == OP_RSP_I || hdr.opcode == OP_RSP_S ||
                      hdr.opcode == OP_RSP_I_DATA || hdr.opcode == OP_RSP_S_DATA))
      return int'(COP_COUNT);
    if (hdr.opcode == OP_CMP) return int'(COP_EVICT_DONE);
    if (hdr.dst_id == NODE_SWITCH && hdr.opcode == OP_BI_RSP) return int'(COP_BI_RSP);
    return -1;
  endfunction

  function automatic bit key_held(int key, int at);
    bit held;
    int last_at;
    held = 1'b0;
    last_at = -1;
    foreach (held_ev_key[i])
      if (held_ev_key[i] == key && held_ev_at[i] <= at && held_ev_at[i] >= last_at) begin
        held = held_ev_val[i];
        last_at = held_ev_at[i];
      end
    return held;
  endfunction

  function automatic void held_event(int key, int at, bit value);
    held_ev_key.push_back(key);
    held_ev_at.push_back(at);
    held_ev_val.push_back(value);
  endfunction

  // An operation expected on coh_op_o
  function automatic void expect_op(msg_c msg, int kind);
    msg.op_kind = kind;
    msg.op_at = cyc;
    msg.op_taken_at = -1;
    msg.read_at = -1;
    if (kind == int'(COP_LOOKUP)) op_lookup_q.push_back(msg);
    else op_other_q.push_back(msg);
    if (trace) $display("trace %0d: message %0d expects operation %0d", cyc, msg.id, kind);
  endfunction


  function automatic int order_key(cls_e cls, hdr_t hdr);
    return (cls == CLS_DAT ? 1024 : 0) + int'(hdr.domain) * 64 + int'(hdr.dst_id);
  endfunction

  function automatic void dom_event(int key, int at, int count, int granted);
    dom_ev_key.push_back(key);
    dom_ev_at.push_back(at);
    dom_ev_count.push_back(count);
    dom_ev_granted.push_back(granted);
  endfunction

  function automatic int count_at(int key, int at, bit granted);
    int n;
    n = granted ? (dom_granted.exists(key) ? dom_granted[key] : 0) :
        (dom_count.exists(key) ? dom_count[key] : 0);
    foreach (dom_ev_key[i])
      if (dom_ev_key[i] == key && dom_ev_at[i] <= at) n += granted ? dom_ev_granted[i] : dom_ev_count[i];
    return n;
  endfunction

  // Fold events that every later cycle sees into the counts
  task automatic dom_fold();
    for (int i = dom_ev_key.size() - 1; i >= 0; i--) begin
      if (dom_ev_at[i] <= cyc) begin
        int key;
        key = dom_ev_key[i];
        if (!dom_count.exists(key)) dom_count[key] = 0;
        if (!dom_granted.exists(key)) dom_granted[key] = 0;
        dom_count[key] += dom_ev_count[i];
        dom_granted[key] += dom_ev_granted[i];
        if (dom_count[key] < 0 || dom_granted[key] < 0)
          fail($sformatf("model: count of ordering key %0h below zero", key));
        dom_ev_key.delete(i);
        dom_ev_at.delete(i);
        dom_ev_count.delete(i);
        dom_ev_granted.delete(i);
      end
    end
  endtask

  // Keys held by a message still being received, as the tracker sees them
  function automatic void snap_held();
    held_snap.delete();
    for (int v = 0; v < NUM_VCS; v++)
      if (vc_state[v] == VC_RECV && vc_msg[v].ordered && !vc_msg[v].waiting) held_snap[vc_msg[v].okey] = 1'b1;
    // A message still being received for a queue joins it only at its tail
    for (int c = 0; c < 2; c++) wait_busy_snap[c] = wait_list[c].size() != 0;
  endfunction

  function automatic bit key_live(int key, int at);
    return held_snap.exists(key) || count_at(key, at, 1'b0) > 0;
  endfunction

  function automatic bit class_free(int c, int at);
    int live;
    bit seen[int];
    live = 0;
    foreach (dom_port[key]) if ((key >= 1024) == c && key_live(key, at)) seen[key] = 1'b1;
    foreach (held_snap[key]) if ((key >= 1024) == c) seen[key] = 1'b1;
    return seen.size() < ORDER_PER_CLASS_M;
  endfunction

  // Departure of a message's tail on its egress, some cycles after the fabric
  function automatic void plan_departure(msg_c msg, int earliest);
    int at;
    depart_t report;
    at = earliest;
    while (depart_plan.exists(longint'(at) * MAX_PORTS + msg.egress)) at++;
    report = '0;
    report.valid = 1'b1;
    report.src_port = PORT_W'(PORT_ID);
    report.egr_port = PORT_W'(msg.egress);
    report.hdr = msg.flit[0][HDR_W-1:0];
    depart_plan[longint'(at) * MAX_PORTS + msg.egress] = report;
    if (msg.ordered) dom_event(msg.okey, at + 2, -1, -1);
  endfunction

  // Model helpers: opcodes and headers
  function automatic bit opcode_known(logic [4:0] op);
    case (op)
      5'd0, 5'd1, 5'd2, 5'd3, 5'd8, 5'd9, 5'd10, 5'd11, 5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21,
      5'd22, 5'd24, 5'd25, 5'd26, 5'd27, 5'd28, 5'd29:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic [4:0] rand_opcode(cls_e cls);
    case (cls)
      CLS_REQ: return 5'(urand(4));
      CLS_SNP: return 5'(8 + urand(4));
      CLS_RSP: return 5'(16 + urand(7));
      default: return 5'(24 + urand(6));
    endcase
  endfunction

  // 0: well formed, 1: malformed, 2: malformed only by the position of last
  function automatic int header_check(hdr_t hdr, side_t side);
    logic [4:0] op;
    bit bad;
    bit bad_last;
    op = hdr.opcode;
    bad = !opcode_known(op) || (op[4:3] != side.cls);
    if (side.cls == CLS_DAT) bad |= (hdr.len < 1) || (hdr.len > 4);
    else bad |= (hdr.len != 0);
    // without a filter every message to the switch ID is malformed
    if (hdr.dst_id == NODE_SWITCH) bad |= !FILTER || (op != OP_BI_RSP);
    if (hdr.dst_id == NODE_BCAST) bad |= !(op == 5'd8 || op == 5'd9 || op == 5'd10);
    bad_last = ((hdr.len == 0) != side.last);
    if (bad) return 1;
    if (bad_last) return 2;
    return 0;
  endfunction

  // The ordered bit counts in the request and data classes, and, with a
  // filter, not on a data message with mcast set
  function automatic bit ordered_of(hdr_t hdr, cls_e cls);
    return hdr.ordered && (cls == CLS_REQ || (cls == CLS_DAT && !(FILTER && hdr.mcast)));
  endfunction

  function automatic int route_pick(hdr_t hdr, cls_e cls, output bit unroutable);
    route_entry_t entry;
    int best;
    int best_credit;
    bit ordered;
    entry = route_table[hdr.dst_id];
    ordered = ordered_of(hdr, cls);
    best = -1;
    best_credit = -1;
    for (int i = 0; i < ROUTE_CANDS; i++) begin
      if (entry.valid[i] && entry.cand[i] < NUM_PORTS) begin
        if (ordered) begin
          unroutable = 1'b0;
          return int'(entry.cand[i]);
        end
        if (int'(egr_credit[entry.cand[i]][cls]) > best_credit) begin
          best = int'(entry.cand[i]);
          best_credit = int'(egr_credit[entry.cand[i]][cls]);
        end
      end
    end
    unroutable = (best < 0);
    return best;
  endfunction

  function automatic gen_msg_t error_response(hdr_t hdr, cls_e cls, status_e status);
    gen_msg_t resp;
    resp = '0;
    resp.valid = 1'b1;
    resp.hdr.src_id = NODE_SWITCH;
    resp.hdr.dst_id = hdr.src_id;
    resp.hdr.txn_id = hdr.txn_id;
    resp.hdr.addr = hdr.addr;
    resp.hdr.orig_id = hdr.orig_id;
    resp.hdr.status = status;
    if (cls == CLS_SNP) begin
      resp.cls = CLS_RSP;
      resp.hdr.opcode = OP_RSP_ERR;
      resp.hdr.agent_mask = '1;
    end else if (hdr.opcode == OP_CLEAN_EVICT) begin
      resp.cls = CLS_RSP;
      resp.hdr.opcode = OP_CMP_ERR;
    end else begin
      resp.cls = CLS_DAT;
      resp.hdr.opcode = OP_DATA_ERR;
      resp.hdr.len = LEN_W'(LINE_FLITS);
    end
    return resp;
  endfunction

  // Model helpers: credits
  function automatic int pool_index(pool_e pool);
    return int'(pool);
  endfunction

  function automatic int owed_total();
    int total;
    total = owed_prot + owed_gen;
    for (int v = 0; v < NUM_VCS; v++) total += owed_ded[v];
    return total;
  endfunction

  function automatic bit has_credit(side_t side, int v);
    case (side.pool)
      POOL_DED: return held_ded[v] > 0;
      POOL_PROT: return (side.cls != CLS_REQ) && (held_prot > 0);
      POOL_GEN: return held_gen > 0;
      default: return 1'b0;
    endcase
  endfunction

  // A credit of the pool for VC v cannot reach the sender in the next cycle
  function automatic bit no_credit_is_safe(pool_e pool, int v, cls_e cls);
    if (pool == POOL_PROT && cls == CLS_REQ) return 1'b1;
    if (pool == POOL_PROT) return 1'b0;
    if (pool == POOL_DED) begin
      if (held_ded[v] != 0 || owed_ded[v] != 0) return 1'b0;
      if (pend_ready[v] != 0 || uncertain[v] != 0 || locked[v] != 0) return 1'b0;
      foreach (pend_free_v[i]) if (pend_free_v[i] == v) return 1'b0;
      return 1'b1;
    end
    if (held_gen != 0 || owed_gen != 0) return 1'b0;
    for (int w = 0; w < NUM_VCS; w++) begin
      if (charged[w][POOL_GEN] != 0 && (pend_ready[w] != 0 || uncertain[w] != 0 || locked[w] != 0))
        return 1'b0;
    end
    foreach (pend_free_v[i]) if (charged[pend_free_v[i]][POOL_GEN] != 0) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void free_flit(int v, int eligible_at);
    pend_free_v.push_back(v);
    pend_free_at.push_back(eligible_at);
  endfunction

  // Slots and credits of a message that waits in the error queue
  msg_c locked_msgs[$];

  function automatic void lock_msg(msg_c msg);
    locked[msg.gvc] += msg.flit.size();
    msg.early_freed = 0;
    msg.presented_at = -1;
    locked_msgs.push_back(msg);
  endfunction

  function automatic void release_if_done(msg_c msg);
    int remaining;
    if (msg.need_event || msg.need_resp) return;
    remaining = msg.flit.size() - msg.early_freed;
    locked[msg.gvc] -= remaining;
    uncertain[msg.gvc] += remaining;
    stored_flits -= msg.flit.size();
    foreach (locked_msgs[i]) begin
      if (locked_msgs[i] == msg) begin
        locked_msgs.delete(i);
        break;
      end
    end
  endfunction

  // A credit of a message still in the error queue: reported once, then counted
  // The queue may let go of a message once its response is on turn_msg_o.
  // Its event can still sit in the holding register then, and which message
  // of a VC a credit belongs to is not visible, so release against the event
  // is not checked here (every event is still checked on err_o).
  function automatic int early_pick(int v, bit allowed_only);
    foreach (locked_msgs[i]) begin
      if (locked_msgs[i].gvc != v || locked_msgs[i].early_freed >= locked_msgs[i].flit.size()) continue;
      if (!allowed_only || !locked_msgs[i].need_resp ||
          (locked_msgs[i].presented_at >= 0 && locked_msgs[i].presented_at < cyc))
        return i;
    end
    return -1;
  endfunction

  function automatic void take_early_credit(int v);
    int i;
    i = early_pick(v, 1'b1);
    if (i < 0) i = early_pick(v, 1'b0);
    if (i < 0) return;
    locked_msgs[i].early_freed++;
    locked[v]--;
  endfunction

  function automatic pool_e return_pool(int v, int skip_from);
    int gen;
    int prot;
    gen = charged[v][POOL_GEN];
    prot = charged[v][POOL_PROT];
    for (int t = skip_from; t < cyc; t++) begin
      if (t >= 0 && sent_v[t] == v) begin
        if (sent_p[t] == POOL_GEN) gen--;
        if (sent_p[t] == POOL_PROT) prot--;
      end
    end
    if (gen > 0) return POOL_GEN;
    if (prot > 0) return POOL_PROT;
    return POOL_DED;
  endfunction

  function automatic crd_t make_crd(cls_e cls, int vc, pool_e pool);
    crd_t crd;
    crd.cls = cls;
    crd.vc = VC_W'(vc);
    crd.pool = pool;
    return crd;
  endfunction

  // A freed flit of VC v that a pending credit can stand for
  function automatic bit pending_available(int v);
    return pend_ready[v] + uncertain[v] + locked[v] > 0;
  endfunction

  function automatic void consume_pending(int v);
    if (pend_ready[v] > 0) pend_ready[v]--;
    else if (uncertain[v] > 0) uncertain[v]--;
    else take_early_credit(v);
  endfunction

  function automatic void drop_one_pending(int v);
    if (pend_ready[v] > 0) begin
      pend_ready[v]--;
      return;
    end
    foreach (pend_free_v[i]) begin
      if (pend_free_v[i] == v) begin
        pend_free_v.delete(i);
        pend_free_at.delete(i);
        return;
      end
    end
  endfunction

  // An owed credit, or that of a flit cut by the link going down
  task automatic apply_owed(crd_t crd);
    int v;
    int pool;
    v = int'(crd.cls) * VCS_PER_CLASS + int'(crd.vc);
    pool = int'(crd.pool);
    if (crd.pool == POOL_DED) begin
      if (owed_ded[v] != 0) owed_ded[v] = 0;
      else begin
        cut_pool[v][pool]--;
        charged[v][pool]--;
        drop_one_pending(v);
      end
      held_ded[v]++;
      return;
    end
    if (crd.pool == POOL_PROT && owed_prot > 0) owed_prot--;
    else if (crd.pool == POOL_GEN && owed_gen > 0) owed_gen--;
    else begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (cut_pool[w][pool] > 0) begin
          cut_pool[w][pool]--;
          charged[w][pool]--;
          drop_one_pending(w);
          break;
        end
      end
    end
    if (crd.pool == POOL_PROT) held_prot++;
    else held_gen++;
  endtask

  // Account a returned credit by its own pool, so the sender stays in step
  task automatic apply_credit(crd_t crd);
    int v;
    int w;
    int pool;
    v = int'(crd.cls) * VCS_PER_CLASS + int'(crd.vc);
    pool = int'(crd.pool);
    if (crd.pool == POOL_DED) begin
      if (owed_ded[v] != 0) owed_ded[v] = 0;
      else if (charged[v][pool] > 0 && pending_available(v)) begin
        charged[v][pool]--;
        consume_pending(v);
      end else fail($sformatf("dedicated credit of VC %0d returned with none owed or freed", v));
      held_ded[v]++;
      if (held_ded[v] > 1) fail($sformatf("dedicated credit of VC %0d above its allotment", v));
      return;
    end
    if (crd.pool == POOL_PROT && owed_prot > 0) owed_prot--;
    else if (crd.pool == POOL_GEN && owed_gen > 0) owed_gen--;
    else begin
      w = -1;
      if (charged[v][pool] > 0 && pending_available(v)) w = v;
      for (int x = 0; x < NUM_VCS; x++) if (w < 0 && charged[x][pool] > 0 && pending_available(x)) w = x;
      if (w < 0) fail($sformatf("credit %p returned with none owed or freed in its pool", crd));
      else begin
        charged[w][pool]--;
        consume_pending(w);
      end
    end
    if (crd.pool == POOL_PROT) held_prot++;
    else held_gen++;
    if (held_prot > PROT_CREDITS || held_gen > GEN_CREDITS)
      fail("sender holds more credits than the allotment");
  endtask

  // Check one returned credit against the return order
  task automatic check_credit(crd_t crd);
    int v;
    int lowest;
    int cut_prot;
    int cut_gen;
    crd_t owed_crd;
    pool_e pool_a;
    pool_e pool_b;
    if (!link_hist[cyc-1]) fail($sformatf("credit returned while link_up_i was low (%p)", crd));
    if (crd.pool == 2'd3 || int'(crd.vc) >= VCS_PER_CLASS) begin
      fail($sformatf("credit names a pool or VC that does not exist: %p", crd));
      return;
    end

    // Owed credits first, in a fixed order. A credit of a message cut by the
    // link going down may come either in the owed order or as a pending
    // credit, because both readings of the credit rules allow it.
    lowest = -1;
    for (int w = NUM_VCS - 1; w >= 0; w--) if (owed_ded[w] != 0) lowest = w;
    if (lowest >= 0 || owed_prot > 0 || owed_gen > 0) begin
      cut_prot = 0;
      cut_gen = 0;
      for (int w = 0; w < NUM_VCS; w++) begin
        cut_prot += cut_pool[w][POOL_PROT];
        cut_gen += cut_pool[w][POOL_GEN];
      end
      lowest = -1;
      for (int w = NUM_VCS - 1; w >= 0; w--) if (owed_ded[w] != 0 || cut_pool[w][POOL_DED] != 0) lowest = w;
      if (lowest >= 0) owed_crd = make_crd(cls_e'(lowest / VCS_PER_CLASS), lowest % VCS_PER_CLASS, POOL_DED);
      else if (owed_prot + cut_prot > 0) owed_crd = make_crd(CLS_RSP, 0, POOL_PROT);
      else owed_crd = make_crd(CLS_RSP, 0, POOL_GEN);
      if (crd == owed_crd) begin
        apply_owed(crd);
        return;
      end
      lowest = -1;
      for (int w = NUM_VCS - 1; w >= 0; w--) if (owed_ded[w] != 0) lowest = w;
      if (lowest >= 0) owed_crd = make_crd(cls_e'(lowest / VCS_PER_CLASS), lowest % VCS_PER_CLASS, POOL_DED);
      else if (owed_prot > 0) owed_crd = make_crd(CLS_RSP, 0, POOL_PROT);
      else owed_crd = make_crd(CLS_RSP, 0, POOL_GEN);
      if (crd == owed_crd) apply_owed(crd);
      else begin
        deviation("owed_order", $sformatf("owed credit %p expected next, %p returned", owed_crd, crd));
        apply_credit(crd);
      end
      return;
    end

    // then pending credits, pool by the VC's charges
    v = int'(crd.cls) * VCS_PER_CLASS + int'(crd.vc);
    if (pend_ready[v] + uncertain[v] == 0 && locked[v] == 0 && crd.pool != POOL_DED &&
        crd.cls == CLS_RSP && crd.vc == 0) begin
      for (int w = 0; w < NUM_VCS; w++) begin
        if (cut_pool[w][crd.pool] > 0) begin
          apply_owed(crd);
          return;
        end
      end
    end
    if (pend_ready[v] + uncertain[v] == 0) begin
      if (locked[v] == 0) fail($sformatf("credit %p returned for VC %0d with no freed flit", crd, v));
      else if (early_pick(v, 1'b1) < 0)
        deviation("early_release", $sformatf(
                  "credit %p of VC %0d returned while its message waits in the error queue %s", crd, v,
                  "(its response was not yet on turn_msg_o)"));
    end
    pool_a = return_pool(v, cyc - 1);
    pool_b = return_pool(v, cyc - 2);
    if (crd.pool != pool_a && crd.pool != pool_b)
      fail($sformatf("credit %p for VC %0d names the wrong pool, expected %s", crd, v, pool_a.name()));
    if (cut_pool[v][crd.pool] > 0) cut_pool[v][crd.pool]--;
    else if (cut_pool[v][0] + cut_pool[v][1] + cut_pool[v][2] > 0) begin
      for (int p = 0; p < 3; p++) begin
        if (cut_pool[v][p] > 0) begin
          cut_pool[v][p]--;
          break;
        end
      end
    end
    apply_credit(crd);
  endtask

  // Queue helpers
  function automatic void set_head(int q);
    msg_c msg;
    if (voq[q].size() == 0) return;
    msg = voq[q][0];
    head_may[q] = (msg.vis > gate_may[q]) ? msg.vis : gate_may[q];
    head_exact[q] = (msg.vis > gate_exact[q]) ? msg.vis : gate_exact[q];
    head_hi_start[q] = head_may[q] - 2;
    head_lo_start[q] = head_exact[q] + 2;
  endfunction

  function automatic void voq_push(msg_c msg, int tail_cycle);
    int q;
    q = int'(msg.cls) * NUM_PORTS + msg.egress;
    msg.vis = tail_cycle + 2;
    voq[q].push_back(msg);
    if (voq[q].size() == 1) set_head(q);
    if (trace) $display("trace %0d: message %0d to VOQ %0d, visible %0d", cyc, msg.id, q, msg.vis);
  endfunction

  function automatic void add_flex(err_e etype, hdr_t hdr, int earliest, msg_c msg);
    flex_evt_c evt;
    evt = new;
    evt.etype = etype;
    evt.hdr = hdr;
    evt.earliest = earliest;
    evt.msg = msg;
    flex_q.push_back(evt);
  endfunction

  function automatic void add_exact(int at, err_e etype, hdr_t hdr);
    err_evt_t evt;
    evt.valid = 1'b1;
    evt.etype = etype;
    evt.port = PORT_W'(PORT_ID);
    evt.hdr = hdr;
    exact_evt[at] = evt;
  endfunction

  // A partly received message discarded through the error queue
  function automatic void discard_msg(msg_c msg, err_e etype, int t);
    msg.need_event = 1'b1;
    msg.need_resp = 1'b0;
    lock_msg(msg);
    add_flex(etype, msg.hdr, t + 5, msg);
  endfunction

  function automatic void time_out(int q, int tick_cycle, int count);
    msg_c msg;
    msg = voq[q].pop_front();
    if (trace) $display("trace %0d: model times out message %0d of VOQ %0d at tick %0d", cyc, msg.id, q, tick_cycle);
    cover_hit(msg.cls == CLS_REQ || msg.cls == CLS_SNP ? "timeout_with_response" :
              "timeout_dropped");
    gate_may[q] = tick_cycle + 2;
    gate_exact[q] = tick_cycle + 3 + count;
    set_head(q);
    msg.need_event = 1'b1;
    msg.need_resp = (msg.cls == CLS_REQ || msg.cls == CLS_SNP);
    lock_msg(msg);
    add_flex(ERR_HEAD_TIMEOUT, msg.hdr, tick_cycle + 5, msg);
    if (msg.ordered) begin
      dom_event(msg.okey, tick_cycle + 3 + count, -1, 0);
      cover_hit("ordered_timeout");
    end
    if (msg.need_resp) begin
      msg.resp = error_response(msg.hdr, msg.cls, ST_TIMEOUT);
      msg.resp_earliest = tick_cycle + 4;
      msg.resp_group = tick_cycle;
      resp_q[LIST_TIMEOUT].push_back(msg);
    end
  endfunction

  // A whole message goes to its VOQ, or to the wait queue of its class
  function automatic void order_append(msg_c msg, int t);
    if (msg.op_kind == int'(COP_COUNT)) begin
      cover_hit("op_count");
      expect_op(msg, msg.op_kind);
      return;
    end
    if (msg.waiting) begin
      wait_list[msg.cls == CLS_DAT].push_back(msg);
      wait_from[msg.cls == CLS_DAT].push_back(t + 2);
      return;
    end
    voq_push(msg, t);
    rx_pushed = msg;
    if (msg.ordered) dom_event(msg.okey, t + 2, 1, 0);
  endfunction

  // Release of a wait-queue head in this cycle, after the rx flit was modelled
  function automatic void release_model();
    bit can[2];
    bit live[2];
    bit unroutable[2];
    int port[2];
    int c;
    msg_c msg;
    if (link_due.exists(cyc)) begin
      int q;
      msg = link_due[cyc];
      link_due.delete(cyc);
      q = int'(msg.cls) * NUM_PORTS + msg.egress;
      if (msg.ordered) held_event(msg.okey, cyc + 1, 1'b0);
      if (rx_pushed != null && int'(rx_pushed.cls) * NUM_PORTS + rx_pushed.egress == q) begin
        msg.vis = cyc + 1;
        voq[q].insert(voq[q].size() - 1, msg);
        set_head(q);
        cover_hit("link_beside_rx");
      end else begin
        voq_push(msg, cyc - 1);
      end
      if (wait_list[0].size() != 0 || wait_list[1].size() != 0) cover_hit("link_blocks_wait");
      return;
    end
    for (int k = 0; k < 2; k++) begin
      can[k] = 1'b0;
      if (wait_list[k].size() == 0 || wait_from[k][0] > cyc) continue;
      msg = wait_list[k][0];
      live[k] = key_live(msg.okey, cyc);
      port[k] = live[k] ? dom_port[msg.okey] : route_pick(msg.hdr, msg.cls, unroutable[k]);
      if (live[k]) unroutable[k] = 1'b0;
      can[k] = ((live[k] && !key_held(msg.okey, cyc)) || (!live[k] && class_free(k, cyc))) &&
               !(unroutable[k] && rx_job_now);
    end
    if (!can[0] && !can[1]) return;
    c = (can[0] && can[1]) ? int'(wait_prio) : int'(can[1]);
    if (can[0] && can[1]) wait_prio = !c;
    msg = wait_list[c].pop_front();
    void'(wait_from[c].pop_front());
    msg.waiting = 1'b0;
    cover_hit("ordered_released");
    if (unroutable[c]) begin
      cover_hit("released_unroutable");
      msg.need_event = 1'b1;
      msg.need_resp = (msg.cls == CLS_REQ);
      lock_msg(msg);
      add_flex(ERR_UNROUTABLE, msg.hdr, cyc + 4, msg);
      if (msg.need_resp) begin
        msg.resp = error_response(msg.hdr, msg.cls, ST_UNROUTABLE);
        msg.resp_earliest = cyc + 3;
        msg.resp_group = cyc - 1;
        resp_q[LIST_RX].push_back(msg);
      end
      return;
    end
    msg.egress = port[c];
    if (!live[c]) dom_port[msg.okey] = port[c];
    if (msg.op_kind == int'(COP_LOOKUP)) begin
      cover_hit("lookup_after_wait");
      expect_op(msg, msg.op_kind);
      dom_event(msg.okey, cyc + 1, 1, 0);
      held_event(msg.okey, cyc + 1, 1'b1);
      return;
    end
    begin
      int q;
      q = int'(msg.cls) * NUM_PORTS + msg.egress;
      // A released message is linked ahead of an rx message of the same cycle
      if (rx_pushed != null && int'(rx_pushed.cls) * NUM_PORTS + rx_pushed.egress == q) begin
        msg.vis = cyc + 1;
        voq[q].insert(voq[q].size() - 1, msg);
        set_head(q);
        cover_hit("release_beside_rx");
      end else begin
        voq_push(msg, cyc - 1);
      end
    end
    dom_event(msg.okey, cyc + 1, 1, 0);
  endfunction

  // Model of one rx flit, run in the cycle after it was on rx
  task automatic rx_model(int t, flit_t data, side_t side, bit credit);
    int v;
    int check;
    bit unroutable;
    int kind;
    bit consume;
    bit hold;
    bit ord_wait;
    bit ord_live;
    bit ord_table_unroutable;
    int egress;
    hdr_t hdr;
    msg_c msg;
    flit_t stored;

    ord_wait = 1'b0;
    ord_live = 1'b0;
    if (trace)
      $display("trace %0d: rx flit of %0d cls %0d vc %0d last %0b pool %0d credit %0b hdr %h", cyc, t,
               side.cls, side.vc, side.last, side.pool, credit, data[HDR_W-1:0]);
    if (!link_hist[t] || int'(side.vc) >= VCS_PER_CLASS) begin
      add_exact(t + 2, ERR_NO_CREDIT, data[HDR_W-1:0]);
      cover_hit("flit_without_link_or_vc");
      return;
    end
    v = int'(side.cls) * VCS_PER_CLASS + int'(side.vc);
    if (credit) rx_flit_exp[t+2] = 1'b1;

    case (vc_state[v])
      VC_DROP: begin
        if (credit) free_flit(v, t + 3);
        if (side.last) vc_state[v] = VC_IDLE;
      end

      VC_IDLE: begin
        hdr = data[HDR_W-1:0];
        if (!credit) begin
          add_exact(t + 2, ERR_NO_CREDIT, hdr);
          cover_hit("header_without_credit");
          if (!side.last) vc_state[v] = VC_DROP;
          return;
        end
        check = header_check(hdr, side);
        if (check != 0) begin
          if (check == 1) add_exact(t + 2, ERR_MALFORMED, hdr);
          else add_flex(ERR_MALFORMED, hdr, t + 2, null);
          cover_hit("malformed_header");
          free_flit(v, t + 3);
          if (!side.last) vc_state[v] = VC_DROP;
          return;
        end
        egress = route_pick(hdr, side.cls, unroutable);
        kind = cop_of(hdr);
        consume = kind == int'(COP_SNOOP) || kind == int'(COP_BI_RSP);
        hold = kind == int'(COP_LOOKUP) || kind == int'(COP_EVICT_DONE);
        if (consume) unroutable = 1'b0;
        if (ordered_of(hdr, side.cls)) begin
          int key;
          int c;
          key = order_key(side.cls, hdr);
          c = (side.cls == CLS_DAT);
          ord_wait = wait_busy_snap[c] || (!key_live(key, t + 1) && !class_free(c, t + 1)) ||
                     (key_live(key, t + 1) && key_held(key, t + 1));
          ord_live = !ord_wait && key_live(key, t + 1);
          if (ord_live) egress = dom_port[key];
          if (ord_wait || ord_live) unroutable = 1'b0;
          if (ord_wait) cover_hit("ordered_waits");
          if (ord_live && egress != route_pick(hdr, side.cls, ord_table_unroutable))
            cover_hit("pinned_off_table");
        end
        if (unroutable && (side.cls == CLS_RSP || side.cls == CLS_DAT)) begin
          add_exact(t + 2, ERR_UNROUTABLE, hdr);
          cover_hit("unroutable_dropped");
          free_flit(v, t + 3);
          if (!side.last) vc_state[v] = VC_DROP;
          return;
        end
        msg = new;
        msg.id = msg_count++;
        msg.gvc = v;
        msg.cls = side.cls;
        msg.hdr = hdr;
        msg.egress = egress;
        msg.ordered = ordered_of(hdr, side.cls);
        msg.vc = VC_W'(int'(hdr.domain) % VCS_PER_CLASS);
        msg.okey = order_key(side.cls, hdr);
        msg.waiting = msg.ordered && ord_wait;
        msg.op_kind = kind;
        stored = data;
        if (side.cls == CLS_DAT && hdr.poison) begin
          hdr_t rewritten;
          rewritten = hdr;
          rewritten.opcode = OP_DATA_ERR;
          rewritten.status = ST_POISON;
          stored[HDR_W-1:0] = rewritten;
          add_exact(t + 2, ERR_POISON, hdr);
          cover_hit("poison");
        end
        msg.flit.push_back(stored);
        msg.pool.push_back(side.pool);
        stored_flits++;
        if (unroutable) begin
          add_exact(t + 2, ERR_UNROUTABLE, hdr);
          cover_hit("unroutable_with_response");
          msg.need_event = 1'b0;
          msg.need_resp = 1'b1;
          msg.resp = error_response(hdr, side.cls, ST_UNROUTABLE);
          msg.resp_earliest = t + 4;
          msg.resp_group = t;
          lock_msg(msg);
          resp_q[LIST_RX].push_back(msg);
          rx_job_now = 1'b1;
          return;
        end
        if (msg.ordered && !msg.waiting && !ord_live) dom_port[msg.okey] = egress;
        if (consume) begin
          cover_hit(kind == int'(COP_SNOOP) ? "op_snoop" : "op_bi_response");
          expect_op(msg, kind);
          return;
        end
        if (hold && !msg.waiting) begin
          cover_hit(kind == int'(COP_LOOKUP) ? "op_lookup" : "op_evict_done");
          expect_op(msg, kind);
          if (msg.ordered) begin
            dom_event(msg.okey, t + 2, 1, 0);
            held_event(msg.okey, t + 2, 1'b1);
            cover_hit("ordered_read_held");
          end
          return;
        end
        if (side.last) order_append(msg, t);
        else begin
          vc_state[v] = VC_RECV;
          vc_msg[v] = msg;
          vc_k[v] = 1;
        end
      end

      default: begin
        msg = vc_msg[v];
        if (!credit) begin
          rx_job_now = 1'b1;
          discard_msg(msg, ERR_NO_CREDIT, t);
          cover_hit("payload_without_credit");
          vc_state[v] = side.last ? VC_IDLE : VC_DROP;
          return;
        end
        if ((vc_k[v] == int'(msg.hdr.len)) != side.last) begin
          free_flit(v, t + 3);
          rx_job_now = 1'b1;
          discard_msg(msg, ERR_MALFORMED, t);
          cover_hit(side.last ? "early_last" : "missing_last");
          vc_state[v] = side.last ? VC_IDLE : VC_DROP;
          return;
        end
        stored = (msg.cls == CLS_DAT && msg.hdr.poison) ? '0 : data;
        msg.flit.push_back(stored);
        msg.pool.push_back(side.pool);
        stored_flits++;
        vc_k[v]++;
        if (side.last) begin
          order_append(msg, t);
          vc_state[v] = VC_IDLE;
        end
      end
    endcase
  endtask

  // Link going down: partial messages are discarded and their credits owed
  function automatic void link_down_model();
    bit cut;
    cut = 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (held_ded[v] != 0) owed_ded[v] = 1;
      held_ded[v] = 0;
      if (vc_state[v] == VC_RECV) begin
        msg_c msg;
        msg = vc_msg[v];
        cut = 1'b1;
        foreach (msg.pool[i]) begin
          cut_pool[v][msg.pool[i]]++;
          free_flit(v, cyc + 3);
        end
        stored_flits -= msg.flit.size();
      end
      vc_state[v] = VC_IDLE;
    end
    // the sender abandons the rest of every message it had started
    for (int v = 0; v < NUM_VCS; v++) begin
      if (send_busy[v]) begin
        while (send_q[v].size() != 0) begin
          tx_flit_c flit;
          flit = send_q[v].pop_front();
          if (flit.side.last) break;
        end
        send_busy[v] = 1'b0;
      end
    end
    owed_prot += held_prot;
    owed_gen += held_gen;
    held_prot = 0;
    held_gen = 0;
    if (cut) cover_hit("link_down_cut_message");
    if (trace) begin
      $display("trace %0d: link down, owed protected %0d general %0d", cyc, owed_prot, owed_gen);
      for (int v = 0; v < NUM_VCS; v++)
        $display("trace   VC %0d charged %0d/%0d/%0d pending %0d uncertain %0d locked %0d", v,
                 charged[v][0], charged[v][1], charged[v][2], pend_ready[v], uncertain[v], locked[v]);
    end
    cover_hit("link_down");
  endfunction

  function automatic void reset_model();
    for (int v = 0; v < NUM_VCS; v++) begin
      held_ded[v] = 0;
      owed_ded[v] = 1;
      for (int p = 0; p < 3; p++) charged[v][p] = 0;
      for (int p = 0; p < 3; p++) cut_pool[v][p] = 0;
      pend_ready[v] = 0;
      uncertain[v] = 0;
      locked[v] = 0;
      vc_state[v] = VC_IDLE;
      send_q[v].delete();
      send_busy[v] = 1'b0;
    end
    held_prot = 0;
    held_gen = 0;
    owed_prot = PROT_CREDITS;
    owed_gen = GEN_CREDITS;
    pend_free_v.delete();
    locked_msgs.delete();
    pend_free_at.delete();
    stored_flits = 0;
    for (int q = 0; q < NUM_VOQS; q++) begin
      voq[q].delete();
      gate_may[q] = 0;
      gate_exact[q] = 0;
      amb_timeout[q] = 1'b0;
    end
    input_free_at = 0;
    gnt_next = '0;
    gnt_next_msg = null;
    gnt_arriving_msg = null;
    last_grant_at = -100;
    last_grant_len = 0;
    foreach (other_until[o]) begin
      other_until[o] = -1;
      other_now[o] = 1'b0;
      other_before[o] = 1'b0;
    end
    decided_q = -1;
    fast_msg = null;
    exact_evt.delete();
    rx_flit_exp.delete();
    fab_exp.delete();
    flex_q.delete();
    resp_q[0].delete();
    resp_q[1].delete();
    prev_turn = '0;
    prev_turn_ready = 1'b0;
    dom_port.delete();
    dom_path.delete();
    dom_count.delete();
    dom_granted.delete();
    dom_ev_key.delete();
    dom_ev_at.delete();
    dom_ev_count.delete();
    dom_ev_granted.delete();
    wait_list[0].delete();
    wait_list[1].delete();
    wait_from[0].delete();
    wait_from[1].delete();
    wait_prio = 1'b0;
    depart_plan.delete();
    op_other_q.delete();
    op_lookup_q.delete();
    held_msgs.delete();
    link_due.delete();
    held_ev_key.delete();
    held_ev_at.delete();
    held_ev_val.delete();
    prev_op = '0;
    prev_op_ready = 1'b0;
    foreach (prev_lkp[s]) begin
      prev_lkp[s] = '0;
      prev_lkp_ready[s] = 1'b0;
    end
    foreach (slot_gen[i]) slot_gen[i] = 1'b0;
  endfunction

  // Stimulus: route table with routable, unroutable and mixed entries
  function automatic route_entry_t rand_route(int dst);
    route_entry_t entry;
    int count;
    entry = '0;
    if (dst >= 56 && dst < 60) begin
      for (int i = 0; i < ROUTE_CANDS; i++) begin
        entry.valid[i] = 1'(urand(2));
        entry.cand[i] = PORT_W'(NUM_PORTS + urand(32 - NUM_PORTS));
      end
      return entry;
    end
    count = 1 + urand(ROUTE_CANDS);
    for (int i = 0; i < ROUTE_CANDS; i++) begin
      entry.cand[i] = PORT_W'(urand(NUM_PORTS + 4));
      entry.valid[i] = 1'(urand(2));
    end
    entry.valid[urand(ROUTE_CANDS)] = 1'b1;
    for (int i = 0; i < ROUTE_CANDS; i++) begin
      if (entry.valid[i] && entry.cand[i] >= NUM_PORTS) entry.cand[i] = PORT_W'(urand(NUM_PORTS));
      if (count == 1 && i > 0 && chance(500)) entry.valid[i] = 1'b0;
    end
    if (entry.valid == '0) entry.valid[0] = 1'b1;
    if (entry.cand[0] >= NUM_PORTS) entry.cand[0] = PORT_W'(urand(NUM_PORTS));
    // Entries 60 and 61 may lose every candidate
    if ((dst == 60 || dst == 61) && chance(500)) begin
      for (int i = 0; i < ROUTE_CANDS; i++) entry.cand[i] = PORT_W'(NUM_PORTS + urand(32 - NUM_PORTS));
    end
    return entry;
  endfunction

  // Stimulus: one message as a list of flits on VC v
  function automatic void gen_message(int v);
    cls_e cls;
    hdr_t hdr;
    int flits;
    int last_at;
    int kind;
    bit err;
    tx_flit_c flit;
    flit_t data;

    cls = cls_e'(v / VCS_PER_CLASS);
    hdr = hdr_t'({rnd32(), rnd32(), rnd32(), rnd32()});
    hdr.opcode = opcode_e'(rand_opcode(cls));
    hdr.dst_id = NODE_W'(urand(dst_count));
    if (cls == CLS_SNP && chance(100)) begin
      hdr.dst_id = NODE_BCAST;
      hdr.opcode = opcode_e'(5'(8 + urand(3)));
    end
    if (cls == CLS_RSP && chance(60)) begin
      hdr.dst_id = NODE_SWITCH;
      hdr.opcode = OP_BI_RSP;
    end
    hdr.len = (cls == CLS_DAT) ? LEN_W'(chance(500) ? LINE_FLITS : 1 + urand(4)) : '0;
    hdr.poison = (cls == CLS_DAT) ? chance(p_poison) : 1'(urand(2));
    flits = int'(hdr.len) + 1;
    last_at = flits - 1;

    // Error injection
    err = chance(p_err);
    kind = urand(9);
    if (err) begin
      case (kind)
        0: hdr.opcode = opcode_e'(5'(urand(2) ? 4 + urand(4) : (urand(2) ? 12 + urand(4) : 23)));
        1: hdr.opcode = opcode_e'(rand_opcode(cls_e'((int'(cls) + 1 + urand(3)) % 4)));
        2: begin
          hdr.len = (cls == CLS_DAT) ? LEN_W'(urand(2) ? 0 : 5 + urand(3)) : LEN_W'(1 + urand(4));
          flits = 1 + urand(5);
          last_at = flits - 1;
        end
        3: begin
          // tail early, possibly on the header. At least two payload
          // flits, so that a tail on a payload flit is drawn often enough.
          if (cls == CLS_DAT && hdr.len >= 1) begin
            if (hdr.len < 2) hdr.len = LEN_W'(2 + urand(3));
            flits = urand(int'(hdr.len)) + 1;
            last_at = flits - 1;
          end
        end
        4: begin
          // tail missing at flit len + 1
          flits = int'(hdr.len) + 2 + urand(3);
          last_at = flits - 1;
        end
        5: begin
          hdr.dst_id = NODE_SWITCH;
          if (hdr.opcode == OP_BI_RSP) hdr.opcode = OP_RSP_I;
        end
        6: begin
          hdr.dst_id = NODE_BCAST;
          if (cls == CLS_SNP) hdr.opcode = OP_BI_SNP;
        end
        default: hdr.dst_id = NODE_W'(56 + urand(6));
      endcase
    end

    // Ordered traffic uses its own keys. Every other destination is sent
    // unordered, so that an error that changes the destination never meets
    // a pinned domain in a test whose route entries of those keys are frozen.
    if (cls == CLS_REQ || cls == CLS_DAT) begin
      if (!err) begin
        hdr.ordered = chance(p_ordered);
        if (hdr.ordered) begin
          hdr.domain = DOMAIN_W'(urand(ord_domains));
          hdr.dst_id = NODE_W'(ord_dst[urand(ord_dst.size())]);
        end
      end
      if (!(hdr.dst_id inside {ord_dst})) hdr.ordered = 1'b0;
    end

    for (int i = 0; i < flits; i++) begin
      flit = new;
      data = rand_flit();
      if (i == 0) data[HDR_W-1:0] = hdr;
      flit.data = data;
      flit.side.cls = cls;
      flit.side.vc = VC_W'(v % VCS_PER_CLASS);
      flit.side.last = (i == last_at);
      flit.side.pool = POOL_DED;
      flit.try_nocredit = chance(p_nocredit);
      send_q[v].push_back(flit);
    end
  endfunction

  // Allocator stand-in: grants one offered head when the input is free
  function automatic alloc_gnt_t pick_grant();
    alloc_gnt_t gnt;
    int cands[$];
    int q;
    int c;
    int o;
    gnt = '0;
    if (cyc < input_free_at || grant_stall || !chance(p_grant)) return gnt;
    for (q = 0; q < NUM_VOQS; q++) begin
      c = q / NUM_PORTS;
      o = q % NUM_PORTS;
      if (alloc_req[c][o].valid && voq[q].size() != 0 && cyc >= head_may[q]) cands.push_back(q);
    end
    if (cands.size() == 0) return gnt;
    q = cands[urand(cands.size())];
    c = q / NUM_PORTS;
    o = q % NUM_PORTS;
    gnt.valid = 1'b1;
    gnt.port = PORT_W'(o);
    gnt.cls = cls_e'(c);
    gnt.vc = alloc_req[c][o].ordered ? alloc_req[c][o].vc : VC_W'(urand(VCS_PER_CLASS));
    gnt.path = PATH_W'(urand(NUM_PATHS));
    return gnt;
  endfunction

  // Registered allocator stand-in. The grant decided in this cycle arrives
  // in the next. For the queue that the arriving grant names, the second
  // message stands in for the head, which the unit pops only on arrival.
  // The grant is fast when neither the input nor its output was granted or
  // busy in the cycle before the decision, as in the allocator. Other
  // inputs take outputs for a few cycles at random.
  function automatic alloc_gnt_t pick_grant_reg(alloc_gnt_t arriving);
    alloc_gnt_t gnt;
    alloc_req_t req;
    int cands[$];
    int due[$];
    int arriving_q;
    int q;
    int c;
    int o;
    bit second;
    gnt = '0;
    decided_q = -1;
    for (o = 0; o < NUM_PORTS; o++) begin
      other_before[o] = other_now[o];
      if (other_until[o] < cyc && chance(p_other_busy)) other_until[o] = cyc + urand(MAX_MSG_FLITS);
      other_now[o] = other_until[o] >= cyc;
    end
    arriving_q = arriving.valid ? int'(arriving.cls) * NUM_PORTS + int'(arriving.port) : -1;
    if (cyc <= last_grant_at + last_grant_len) return gnt;

    // candidates
    for (q = 0; q < NUM_VOQS; q++) begin
      c = q / NUM_PORTS;
      o = q % NUM_PORTS;
      if (other_now[o]) continue;
      if (q == arriving_q) begin
        if (alloc_req[c][o].next_valid && voq[q].size() >= 2 && voq[q][1].vis <= cyc)
          cands.push_back(q);
      end else if (alloc_req[c][o].valid && voq[q].size() != 0 && cyc >= head_may[q]) begin
        cands.push_back(q);
        if (tick && head_timeout != 0 &&
            ticks_between(head_lo_start[q], cyc - 1) >= head_timeout)
          due.push_back(q);
      end
    end

    // choice: a head that this tick times out, the second, or any
    if (due.size() != 0 && chance(p_tmo_grant)) q = due[urand(due.size())];
    else if (grant_stall || !chance(p_grant) || cands.size() == 0) return gnt;
    else if (arriving_q >= 0 && arriving_q inside {cands} && chance(p_second)) q = arriving_q;
    else q = cands[urand(cands.size())];
    c = q / NUM_PORTS;
    o = q % NUM_PORTS;
    second = (q == arriving_q);
    req = alloc_req[c][o];
    gnt.valid = 1'b1;
    gnt.port = PORT_W'(o);
    gnt.cls = cls_e'(c);
    if (second) gnt.vc = req.next_ordered ? req.next_vc : VC_W'(urand(VCS_PER_CLASS));
    else gnt.vc = req.ordered ? req.vc : VC_W'(urand(VCS_PER_CLASS));
    gnt.path = PATH_W'(urand(NUM_PATHS));
    gnt.fast = (last_grant_at + last_grant_len < cyc - 1) && !other_before[o];
    gnt_next_msg = voq[q][second ? 1 : 0];

    // covers
    if (second) cover_hit("second_granted");
    else if (last_grant_at == cyc - 1 && arriving_q >= 0) cover_hit("grant_after_single_other_queue");
    if (last_grant_len != 0 && cyc == last_grant_at + last_grant_len + 1)
      cover_hit("grant_behind_multi_flit");
    if (gnt.fast) cover_hit(gnt_next_msg.flit.size() > 1 ? "fast_grant_multi_flit" : "fast_grant");
    else cover_hit("grant_not_fast");
    if (!second) decided_q = q;
    last_grant_at = cyc;
    last_grant_len = gnt_next_msg.flit.size() - 1;
    return gnt;
  endfunction

  task automatic apply_grant(alloc_gnt_t gnt);
    int q;
    msg_c msg;
    fab_exp_c expect_flit;
    int flits;
    int planned;
    q = int'(gnt.cls) * NUM_PORTS + int'(gnt.port);
    msg = voq[q].pop_front();
    flits = msg.flit.size();
    if (reg_grant && msg != gnt_arriving_msg) begin
      fail($sformatf("grant of VOQ (class %0d, egress %0d) pops message %0d, decided on message %0d",
                     gnt.cls, gnt.port, msg.id, gnt_arriving_msg == null ? -1 : gnt_arriving_msg.id));
    end
    if (msg.ordered) begin
      dom_event(msg.okey, cyc + 1, 0, 1);
      dom_path[msg.okey] = int'(gnt.path);
    end
    // Where a fast grant leaves is known in its own cycle
    if (reg_grant && gnt.fast) begin
      fast_msg = msg;
      fast_vc = gnt.vc;
      fast_at = cyc;
    end
    planned = (reg_grant && gnt.fast) ? 0 : flits;
    for (int k = 0; k < planned; k++) begin
      expect_flit = new;
      expect_flit.msg = msg;
      expect_flit.k = k;
      expect_flit.vc = gnt.vc;
      if (fab_exp.exists(cyc + 1 + k)) fail("two flits due on the fabric in one cycle");
      fab_exp[cyc+1+k] = expect_flit;
      free_flit(msg.gvc, cyc + 3 + k);
    end
    input_free_at = cyc + flits;
    gate_may[q] = cyc + 1;
    gate_exact[q] = (flits == 1) ? cyc + 1 : cyc + flits;
    set_head(q);
    amb_timeout[q] = 1'b0;
  endtask

  // Messages timed out on one tick may enter their list in any order
  function automatic int resp_find(int list);
    foreach (resp_q[list][i]) begin
      if (resp_q[list][i].resp_group != resp_q[list][0].resp_group) break;
      if (resp_q[list][i].resp == turn_msg && resp_q[list][i].resp_earliest <= cyc) return i;
    end
    return -1;
  endfunction

  // Fabric output of one cycle. With the registered stand-in it is checked
  // after the inputs of the cycle are driven, because a fast grant forms the
  // head's meta from the grant itself.
  task automatic check_fabric();
    fab_meta_t meta_exp;
    fab_exp_c expect_flit;
    flit_t data_exp;
    int start;
    bit quiet;
    if (fast_msg != null && fast_at == cyc) begin
      start = (fab_meta.valid && fab_meta.head && !fab_exp.exists(cyc)) ? cyc : cyc + 1;
      cover_hit(start == cyc ? "fast_sent" : "fast_not_taken");

      // A message that arrived at an idle unit, with no other message in
      // any VOQ and no flit on the fabric until its grant, is read ahead
      // in its first cycle at the head, so its fast grant must send it at
      // once. Not with timeouts, because the model drops a timed-out head
      // from its VOQ before the unit does.
      quiet = fast_msg.vis >= 1 && head_timeout == 0;
      for (int c = fast_msg.vis - 1; quiet && c <= cyc; c++)
        if (voq_total_at[c] > int'(c >= fast_msg.vis)) quiet = 1'b0;
      for (int c = fast_msg.vis; quiet && c < cyc; c++) if (fab_due_at[c]) quiet = 1'b0;
      if (quiet) begin
        cover_hit("fast_at_zero_load");
        if (start != cyc)
          fail($sformatf("fast grant of message %0d, alone at the head since cycle %0d, not sent in its cycle",
                         fast_msg.id, fast_msg.vis));
      end

      if (start == cyc && fast_msg.flit.size() > 1) cover_hit("fast_sent_multi_flit");
      for (int k = 0; k < fast_msg.flit.size(); k++) begin
        expect_flit = new;
        expect_flit.msg = fast_msg;
        expect_flit.k = k;
        expect_flit.vc = fast_vc;
        if (fab_exp.exists(start + k)) fail("two flits due on the fabric in one cycle");
        fab_exp[start+k] = expect_flit;
        free_flit(fast_msg.gvc, start + k + 2);
      end
      fast_msg = null;
    end
    fab_due_at[cyc] = fab_exp.exists(cyc);
    if (fab_exp.exists(cyc)) begin
      expect_flit = fab_exp[cyc];
      meta_exp.valid = 1'b1;
      meta_exp.src_port = PORT_W'(PORT_ID);
      meta_exp.dst_port = PORT_W'(expect_flit.msg.egress);
      meta_exp.cls = expect_flit.msg.cls;
      meta_exp.vc = expect_flit.vc;
      meta_exp.head = (expect_flit.k == 0);
      meta_exp.last = (expect_flit.k == expect_flit.msg.flit.size() - 1);
      data_exp = expect_flit.msg.flit[expect_flit.k];
      if (fab_meta != meta_exp) begin
        fail($sformatf("fab_meta_o %p, expected %p (message %0d flit %0d)", fab_meta, meta_exp,
                       expect_flit.msg.id, expect_flit.k));
      end else if (fab_data != data_exp) begin
        fail($sformatf("fab_data_o of message %0d flit %0d differs: %h, expected %h",
                       expect_flit.msg.id, expect_flit.k, fab_data[HDR_W-1:0], data_exp[HDR_W-1:0]));
      end
      if (expect_flit.k == expect_flit.msg.flit.size() - 1) begin
        stored_flits -= expect_flit.msg.flit.size();
        plan_departure(expect_flit.msg, cyc + 1 + urand(depart_delay));
      end
      fab_exp.delete(cyc);
    end else if (fab_meta.valid) begin
      fail($sformatf("fab_meta_o valid with no granted flit due (%p)", fab_meta));
    end
  endtask

  // Output checks of one cycle
  task automatic check_outputs();
    int matched;

    // error events
    if (exact_evt.exists(cyc)) begin
      if (err != exact_evt[cyc]) begin
        fail($sformatf("err_o expected type %0d hdr %h, seen valid %0b type %0d hdr %h",
                       exact_evt[cyc].etype, exact_evt[cyc].hdr, err.valid, err.etype, err.hdr));
      end
      exact_evt.delete(cyc);
    end else if (err.valid) begin
      matched = -1;
      foreach (flex_q[i]) begin
        if (matched < 0 && flex_q[i].etype == err.etype && flex_q[i].hdr == err.hdr &&
            flex_q[i].earliest <= cyc)
          matched = i;
      end
      if (matched < 0 || err.port != PORT_W'(PORT_ID)) begin
        fail($sformatf("unexpected err_o type %0d port %0d hdr %h", err.etype, err.port, err.hdr));
      end else begin
        if (flex_q[matched].msg != null) begin
          flex_q[matched].msg.need_event = 1'b0;
          release_if_done(flex_q[matched].msg);
        end
        flex_q.delete(matched);
      end
    end

    // rx flit pulses
    if (rx_flit != rx_flit_exp.exists(cyc)) begin
      fail($sformatf("rx_flit_o is %0b, expected %0b", rx_flit, rx_flit_exp.exists(cyc)));
    end
    rx_flit_exp.delete(cyc);

    if (!reg_grant) check_fabric();

    if (!FILTER && coh_op.valid) fail("coh_op_o valid in a build without slices");
    foreach (coh_lkp[s])
      if (!FILTER && coh_lkp[s].valid) fail("coh_lkp_o valid in a build without slices");

    // error responses
    if (prev_turn.valid && !prev_turn_ready && turn_msg != prev_turn) begin
      fail("turn_msg_o changed while it waited for turn_ready_i");
    end
    if (turn_msg.valid) begin
      matched = -1;
      for (int list = 0; list < 2; list++) begin
        if (matched < 0 && resp_find(list) >= 0) matched = list;
      end
      if (matched >= 0) begin
        msg_c shown;
        shown = resp_q[matched][resp_find(matched)];
        if (shown.presented_at < 0) shown.presented_at = cyc;
      end
      if (matched < 0) begin
        fail($sformatf("unexpected turn_msg_o cls %0d hdr %h", turn_msg.cls, turn_msg.hdr));
        foreach (resp_q[l]) if (resp_q[l].size() != 0)
          $display("  list %0d head: cls %0d hdr %h", l, resp_q[l][0].resp.cls, resp_q[l][0].resp.hdr);
      end
    end
  endtask

  task automatic check_requests();
    alloc_req_t req;
    msg_c msg;
    int lo;
    int hi;
    voq_total_at[cyc] = 0;
    for (int q = 0; q < NUM_VOQS; q++) voq_total_at[cyc] += voq[q].size();
    for (int q = 0; q < NUM_VOQS; q++) begin
      req = alloc_req[q/NUM_PORTS][q%NUM_PORTS];
      if (voq[q].size() == 0 || cyc < head_may[q]) begin
        if (req.valid) fail($sformatf("VOQ (class %0d, egress %0d) offered with no whole message",
                                      q / NUM_PORTS, q % NUM_PORTS));
        continue;
      end
      msg = voq[q][0];
      // A head that timed out on the tick of its grant's decision is no
      // longer offered when the grant arrives
      if (!req.valid && gnt_next.valid && q == int'(gnt_next.cls) * NUM_PORTS + int'(gnt_next.port) &&
          head_timeout != 0 && tick_cum[cyc-1] != tick_cum[cyc-2] &&
          ticks_between(head_hi_start[q], cyc - 2) >= head_timeout) begin
        cover_hit("timed_out_head_granted");
        continue;
      end
      if (!req.valid) begin
        if (cyc >= head_exact[q])
          fail($sformatf("VOQ (class %0d, egress %0d) holds message %0d since cycle %0d but is not offered",
                         q / NUM_PORTS, q % NUM_PORTS, msg.id, head_exact[q]));
        continue;
      end
      if (req.pinned != (msg.ordered && count_at(msg.okey, cyc, 1'b1) > 0) ||
          (req.pinned && int'(req.path) != dom_path[msg.okey])) begin
        fail($sformatf("VOQ (class %0d, egress %0d) offers pinned %0b path %0d for message %0d, expected pinned %0b",
                       q / NUM_PORTS, q % NUM_PORTS, req.pinned, req.path, msg.id,
                       msg.ordered && count_at(msg.okey, cyc, 1'b1) > 0));
      end
      if (req.pinned) cover_hit("path_pinned");
      if (req.len != msg.hdr.len || req.ordered != msg.ordered || (msg.ordered && req.vc != msg.vc)) begin
        fail($sformatf("VOQ (class %0d, egress %0d) offers %p, expected message %0d len %0d ordered %0b vc %0d",
                       q / NUM_PORTS, q % NUM_PORTS, req, msg.id, msg.hdr.len, msg.ordered, msg.vc));
      end
      lo = ticks_between(head_lo_start[q], cyc - 2);
      hi = ticks_between(head_hi_start[q], cyc - 1);
      if (age_limit == 0 && req.aged) fail("aged set while AGE_LIMIT is 0");
      if (age_limit != 0 && lo >= age_limit && !req.aged)
        fail($sformatf("VOQ (class %0d, egress %0d) head seen %0d ticks, not aged", q / NUM_PORTS,
                       q % NUM_PORTS, lo));
      if (age_limit != 0 && hi < age_limit && req.aged)
        fail($sformatf("VOQ (class %0d, egress %0d) head aged after %0d ticks", q / NUM_PORTS,
                       q % NUM_PORTS, hi));
      if (req.aged) cover_hit("aged_head");

      // second message
      if (req.next_valid) begin
        if (voq[q].size() < 2) begin
          fail($sformatf("VOQ (class %0d, egress %0d) offers a second message behind message %0d, which is alone",
                         q / NUM_PORTS, q % NUM_PORTS, msg.id));
        end else if (req.next_len != voq[q][1].hdr.len || req.next_ordered != voq[q][1].ordered ||
                     (voq[q][1].ordered && req.next_vc != voq[q][1].vc)) begin
          fail($sformatf("VOQ (class %0d, egress %0d) offers second len %0d ordered %0b vc %0d, expected message %0d len %0d ordered %0b vc %0d",
                         q / NUM_PORTS, q % NUM_PORTS, req.next_len, req.next_ordered, req.next_vc,
                         voq[q][1].id, voq[q][1].hdr.len, voq[q][1].ordered, voq[q][1].vc));
        end
        cover_hit("second_offered");
      end
    end
  endtask

  // Timeouts on a tick, after the grant of the same cycle
  function automatic void tick_model(alloc_gnt_t gnt);
    int lo;
    int hi;
    int granted_q;
    int definite[$];
    granted_q = gnt.valid ? int'(gnt.cls) * NUM_PORTS + int'(gnt.port) : -1;
    if (head_timeout == 0) return;
    amb_count = 0;
    for (int q = 0; q < NUM_VOQS; q++) begin
      if (voq[q].size() == 0 || cyc < head_may[q]) continue;
      lo = ticks_between(head_lo_start[q], cyc - 1);
      hi = ticks_between(head_hi_start[q], cyc - 1);
      // a grant in the tick cycle wins, because the head was offered
      if (q == granted_q) continue;
      // So does a grant decided on this cycle's offer, which arrives after
      // the timeout. The unit may still spend its timeout pick on it.
      if (q == decided_q) begin
        if (hi >= head_timeout) amb_count++;
        if (lo >= head_timeout) cover_hit("grant_of_timed_out_head");
        continue;
      end
      if (lo >= head_timeout) definite.push_back(q);
      else if (hi >= head_timeout) begin
        amb_count++;
        amb_timeout[q] = 1'b1;
        if (trace) $display("trace %0d: VOQ %0d head %0d may time out", cyc, q, voq[q][0].id);
        amb_tick[q] = cyc;
      end
    end
    amb_count += definite.size();
    foreach (definite[i]) time_out(definite[i], cyc, amb_count);
  endfunction

  // Cover a grant of a head that the same tick would time out
  function automatic void tick_model_pre(alloc_gnt_t gnt);
    int q;
    if (!gnt.valid || head_timeout == 0) return;
    q = int'(gnt.cls) * NUM_PORTS + int'(gnt.port);
    if (ticks_between(head_hi_start[q], cyc - 1) >= head_timeout) cover_hit("grant_in_timeout_tick");
  endfunction

  function automatic void resolve_timeouts();
    for (int q = 0; q < NUM_VOQS; q++) begin
      if (!amb_timeout[q]) continue;
      amb_timeout[q] = 1'b0;
      if (amb_tick[q] == cyc - 1 && !alloc_req[q/NUM_PORTS][q%NUM_PORTS].valid)
        time_out(q, cyc - 1, amb_count);
    end
  endfunction

  // Sender: pick a VC that can send and spend by the pool rule
  function automatic bit sender_pick(output tx_flit_c flit, output bit credit);
    int cands[$];
    int v;
    bit can;
    int ded;
    int prot;
    int gen;
    for (v = 0; v < NUM_VCS; v++) begin
      if (send_q[v].size() == 0) continue;
      ded = held_ded[v];
      prot = held_prot;
      gen = held_gen;
      if (just_returned_valid) begin
        if (just_returned.pool == POOL_DED &&
            int'(just_returned.cls) * VCS_PER_CLASS + int'(just_returned.vc) == v)
          ded--;
        if (just_returned.pool == POOL_PROT) prot--;
        if (just_returned.pool == POOL_GEN) gen--;
      end
      can = (ded > 0) || (v / VCS_PER_CLASS != CLS_REQ && prot > 0) || (gen > 0);
      if (can || send_q[v][0].try_nocredit) cands.push_back(v);
    end
    if (cands.size() == 0) return 1'b0;
    v = cands[urand(cands.size())];
    flit = send_q[v].pop_front();
    ded = held_ded[v];
    prot = held_prot;
    gen = held_gen;
    if (just_returned_valid) begin
      if (just_returned.pool == POOL_DED &&
          int'(just_returned.cls) * VCS_PER_CLASS + int'(just_returned.vc) == v)
        ded--;
      if (just_returned.pool == POOL_PROT) prot--;
      if (just_returned.pool == POOL_GEN) gen--;
    end
    credit = 1'b1;
    if (flit.try_nocredit && vc_state[v] != VC_DROP) begin
      if (flit.side.cls == CLS_REQ && chance(500)) begin
        flit.side.pool = POOL_PROT;
        credit = 1'b0;
      end else if (no_credit_is_safe(POOL_DED, v, flit.side.cls)) begin
        flit.side.pool = POOL_DED;
        credit = 1'b0;
      end else if (no_credit_is_safe(POOL_GEN, v, flit.side.cls) && !(ded > 0) &&
                   !(flit.side.cls != CLS_REQ && prot > 0)) begin
        flit.side.pool = POOL_GEN;
        credit = 1'b0;
      end
    end
    if (credit) begin
      if (ded > 0) flit.side.pool = POOL_DED;
      else if (flit.side.cls != CLS_REQ && prot > 0) flit.side.pool = POOL_PROT;
      else if (gen > 0) flit.side.pool = POOL_GEN;
      else begin
        // no spendable credit after all, so the flit waits
        send_q[v].push_front(flit);
        return 1'b0;
      end
    end
    if (credit && !has_credit(flit.side, v)) credit = 1'b0;
    return 1'b1;
  endfunction

  // Knobs per test
  task automatic configure();
    p_send = 700;
    p_new_msg = 200;
    p_grant = 600;
    p_turn_ready = 800;
    p_err = 0;
    p_nocredit = 0;
    p_badvc = 0;
    p_poison = 30;
    p_route_change = 5;
    p_ordered = 400;
    ord_domains = 2;
    ord_dst = '{0, 1};
    frozen_routes = 2;
    depart_delay = 30;
    p_op_ready = 700;
    release_delay = 40;
    grant_phase = 0;
    link_toggle = 0;
    reset_at = 0;
    traffic_cycles = 6000;
    age_limit = 3;
    head_timeout = 0;
    dst_count = 56;
    reg_grant = 1'b0;
    p_second = 0;
    p_other_busy = 0;
    p_tmo_grant = 0;
    if (test_name.len() < 6) $fatal(1, "unknown test %s", test_name);
    case (test_name.substr(test_name.len() - 5, test_name.len() - 1))
      "basic": begin
        required_covers = '{"aged_head", "poison"};
      end
      "rrors": begin
        p_err = 200;
        p_nocredit = 25;
        p_badvc = 10;
        p_poison = 100;
        p_turn_ready = 300;
        age_limit = 0;
        traffic_cycles = 8000;
        required_covers = '{"malformed_header", "unroutable_dropped", "unroutable_with_response",
                            "header_without_credit", "payload_without_credit", "early_last",
                            "missing_last", "flit_without_link_or_vc", "poison"};
      end
      "_full": begin
        p_send = 950;
        p_new_msg = 600;
        grant_phase = 400;
        p_err = 20;
        traffic_cycles = 8000;
        required_covers = '{"buffer_full", "pools_exhausted"};
      end
      "meout": begin
        p_grant = 100;
        grant_phase = 900;
        age_limit = 1;
        head_timeout = 2;
        p_err = 30;
        p_turn_ready = 500;
        traffic_cycles = 10000;
        required_covers = '{"timeout_with_response", "timeout_dropped", "aged_head",
                            "grant_in_timeout_tick", "ordered_timeout"};
      end
      "_link": begin
        link_toggle = 600;
        p_err = 30;
        p_nocredit = 10;
        traffic_cycles = 12000;
        required_covers = '{"link_down", "link_down_cut_message", "flit_without_link_or_vc"};
      end
      "order": begin
        // Many keys on few destinations whose entries change often, so that
        // domains stay pinned across writes and wait for entries
        p_ordered = 850;
        ord_domains = 6;
        ord_dst = '{2, 3, 4, 60};
        frozen_routes = 0;
        p_route_change = 60;
        depart_delay = 120;
        age_limit = 0;
        traffic_cycles = 10000;
        required_covers = '{"ordered_waits", "ordered_released", "released_unroutable",
                            "pinned_off_table", "path_pinned"};
      end
      "slice": begin
        // Slow operation output and late releases, with ordered caching reads
        if (!FILTER) $fatal(1, "test %s needs a build with FILTER set", test_name);
        p_op_ready = 300;
        release_delay = 200;
        p_ordered = 500;
        ord_domains = 3;
        ord_dst = '{2, 3};
        frozen_routes = 0;
        p_route_change = 20;
        traffic_cycles = 10000;
        required_covers = '{"op_lookup", "op_snoop", "op_count", "op_evict_done",
                            "op_bi_response", "ordered_read_held", "lookup_after_wait",
                            "lookup_past_stalled_slice", "stale_release", "link_blocks_wait",
                            "buffer_full", "count_dropped", "count_dropped_with_data",
                            "drop_on_request_ignored"};
      end
      "reset": begin
        reset_at = 3000;
        p_err = 50;
        p_nocredit = 10;
        age_limit = 2;
        head_timeout = 4;
        grant_phase = 700;
        traffic_cycles = 7000;
        required_covers = '{"mid_traffic_reset"};
      end
      "_fast": begin
        // Light load, so that most heads are read ahead before their grant,
        // and slots are reused soon after they are read
        reg_grant = 1'b1;
        p_send = 400;
        p_new_msg = 40;
        p_grant = 500;
        p_second = 500;
        p_other_busy = 150;
        p_err = 20;
        traffic_cycles = 6000;
        required_covers = '{"fast_grant", "fast_grant_multi_flit", "fast_sent",
                            "fast_sent_multi_flit", "fast_at_zero_load", "grant_not_fast"};
      end
      "econd": begin
        // Queues of few destinations fill behind grant stalls, then drain
        // one grant a cycle with their second messages
        reg_grant = 1'b1;
        p_send = 950;
        p_new_msg = 600;
        grant_phase = 150;
        p_grant = 900;
        p_second = 700;
        p_other_busy = 100;
        dst_count = 6;
        p_ordered = 300;
        traffic_cycles = 8000;
        required_covers = '{"second_offered", "second_granted", "grant_after_single_other_queue",
                            "grant_behind_multi_flit", "fast_sent", "fast_not_taken",
                            "buffer_full"};
      end
      "t_tmo": begin
        // Heads time out often, and a head is granted on the tick that
        // times it out, so the grant reaches the unit after the timeout
        reg_grant = 1'b1;
        p_grant = 100;
        grant_phase = 900;
        p_second = 500;
        p_other_busy = 100;
        p_tmo_grant = 500;
        age_limit = 1;
        head_timeout = 2;
        p_err = 30;
        p_turn_ready = 500;
        traffic_cycles = 10000;
        required_covers = '{"grant_of_timed_out_head", "timed_out_head_granted",
                            "timeout_with_response", "timeout_dropped", "second_granted",
                            "fast_sent"};
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase
  endtask

  // Operations taken in this cycle, and the releases the slice stand-in sends
  task automatic op_model();
    if (prev_op.valid && !prev_op_ready && coh_op != prev_op)
      fail("coh_op_o changed before its operation was taken");
    foreach (coh_lkp[s])
      if (prev_lkp[s].valid && !prev_lkp_ready[s] && coh_lkp[s] != prev_lkp[s])
        fail($sformatf("coh_lkp_o[%0d] changed before its Lookup was taken", s));
    if (coh_op.valid && coh_op.kind == COP_LOOKUP) fail("Lookup offered on coh_op_o");
    // Other kinds are read ahead of Lookups, so one that waits is soon offered
    if (!coh_op.valid && op_other_q.size() != 0 &&
        cyc - (op_other_q[0].op_at > other_taken_at ? op_other_q[0].op_at : other_taken_at) > 6)
      fail($sformatf("message %0d has waited %0d cycles for its operation to be offered",
                     op_other_q[0].id, cyc - op_other_q[0].op_at));
    coh_op_ready = !traffic_now ? 1'b1 : chance(p_op_ready);
    foreach (coh_lkp[s])
      coh_lkp_ready[s] = !traffic_now ? 1'b1 :
          (chance(p_op_ready) && !(lookup_stall && s == stall_slice));
    prev_op = coh_op;
    prev_op_ready = coh_op_ready;
    foreach (coh_lkp[s]) begin
      prev_lkp[s] = coh_lkp[s];
      prev_lkp_ready[s] = coh_lkp_ready[s];
    end
    if (coh_op.valid && coh_op_ready) op_taken(coh_op, -1);
    foreach (coh_lkp[s]) if (coh_lkp[s].valid && coh_lkp_ready[s]) op_taken(coh_lkp[s], s);
  endtask

  // One operation taken, on coh_op_o (slice -1) or on the Lookup output of
  // a slice
  task automatic op_taken(coh_op_t op, int slice);
    msg_c msg;
    int index;
    if (op.port != PORT_W'(PORT_ID)) fail($sformatf("operation port %0d", op.port));
    index = -1;
    if (slice >= 0) begin
      if (op.kind != COP_LOOKUP || int'(op.hdr.addr[SLICE_W-1:0]) != slice)
        fail($sformatf("operation kind %0d hdr %h on the Lookup output of slice %0d", op.kind,
                       op.hdr, slice));
      foreach (op_lookup_q[i]) if (index < 0 && op_lookup_q[i].hdr == op.hdr) index = i;
      if (index >= 0) begin
        msg = op_lookup_q[index];
        op_lookup_q.delete(index);
        // Lookups to one slice leave in the order they were made
        foreach (op_lookup_q[i]) begin
          if (int'(op_lookup_q[i].hdr.addr[SLICE_W-1:0]) == slice && op_lookup_q[i].op_at < msg.op_at)
            fail($sformatf("Lookup of message %0d passed that of message %0d to slice %0d", msg.id,
                           op_lookup_q[i].id, slice));
          if (int'(op_lookup_q[i].hdr.addr[SLICE_W-1:0]) != slice &&
              op_lookup_q[i].op_at < msg.op_at) begin
            cover_hit("lookup_passes_other_slice");
            if (lookup_stall && int'(op_lookup_q[i].hdr.addr[SLICE_W-1:0]) == stall_slice)
              cover_hit("lookup_past_stalled_slice");
          end
        end
      end
    end else if (op_other_q.size() != 0 && op_other_q[0].hdr == op.hdr &&
                 int'(op.kind) == op_other_q[0].op_kind) begin
      msg = op_other_q.pop_front();
      index = 0;
      other_taken_at = cyc;
    end
    if (index < 0) begin
      fail($sformatf("unexpected operation kind %0d hdr %h", op.kind, op.hdr));
      if (op_other_q.size() != 0)
        $display("  next other operation: kind %0d hdr %h", op_other_q[0].op_kind, op_other_q[0].hdr);
      return;
    end
    if (trace) $display("trace %0d: operation of message %0d taken, slot %0d gen %0b", cyc, msg.id,
                        op.slot, op.gen);
    msg.op_slot = int'(op.slot);
    msg.op_gen = op.gen;
    if (op.gen != slot_gen[msg.op_slot])
      fail($sformatf("operation of message %0d from slot %0d has generation %0b, expected %0b",
                     msg.id, msg.op_slot, op.gen, slot_gen[msg.op_slot]));
    msg.op_taken_at = cyc;
    case (op.kind)
      COP_SNOOP, COP_BI_RSP: begin
        free_flit(msg.gvc, cyc + 2);
        stored_flits--;
      end
      default: begin
        msg.release_at = cyc + 1 + urand(release_delay);
        held_msgs.push_back(msg);
      end
    endcase
  endtask

  task automatic release_drive();
    msg_c msg;
    int index;
    msg = null;
    coh_rel = '0;
    index = -1;
    foreach (held_msgs[i]) if (index < 0 && held_msgs[i].release_at <= cyc) index = i;
    if (index >= 0) begin
      msg = held_msgs[index];
      held_msgs.delete(index);
    end
    if (msg != null) begin
      coh_rel.valid = 1'b1;
      coh_rel.slot = IBUF_PTR_W'(msg.op_slot);
      coh_rel.gen = msg.op_gen;
      coh_rel.drop = chance(msg.op_kind == int'(COP_COUNT) ? 300 : 50);
      slot_gen[msg.op_slot] = !slot_gen[msg.op_slot];
      if (coh_rel.drop && msg.op_kind == int'(COP_COUNT)) begin
        // A late snoop answer: its flits are freed by the discard walk
        cover_hit("count_dropped");
        if (msg.flit.size() > 1) cover_hit("count_dropped_with_data");
        msg.need_event = 1'b0;
        msg.need_resp = 1'b0;
        lock_msg(msg);
        release_if_done(msg);
        if (trace) $display("trace %0d: drop of message %0d", cyc, msg.id);
        return;
      end
      if (coh_rel.drop) cover_hit("drop_on_request_ignored");
      link_due[cyc+2] = msg;
      if (trace) $display("trace %0d: release of message %0d, linked at %0d", cyc, msg.id, cyc + 2);
      return;
    end
    // A release that names no held message is ignored
    if (chance(20)) begin
      bit stale;
      coh_rel.valid = 1'b1;
      coh_rel.slot = IBUF_PTR_W'(urand(IBUF_DEPTH));
      coh_rel.gen = 1'(urand(2));
      coh_rel.drop = 1'(urand(2));
      stale = 1'b1;
      foreach (held_msgs[i])
        if (held_msgs[i].op_slot == int'(coh_rel.slot) && held_msgs[i].op_gen == coh_rel.gen) stale = 1'b0;
      foreach (op_lookup_q[i]) stale = 1'b0;
      // Counts and eviction completions are held from their arrival, before
      // their operation is taken
      foreach (op_other_q[i])
        if (op_other_q[i].op_kind == int'(COP_EVICT_DONE) || op_other_q[i].op_kind == int'(COP_COUNT))
          stale = 1'b0;
      if (!stale) coh_rel = '0;
      else cover_hit("stale_release");
    end
  endtask

  // Inputs and model, once per cycle at the falling edge
  task automatic step();
    bit credit_now;
    alloc_gnt_t gnt;
    tx_flit_c flit;
    bit flit_credit;
    bit send;
    bit traffic;
    bit near_link_change;
    static bit prev_rx_valid = 1'b0;
    static flit_t prev_rx_data;
    static side_t prev_rx_side;
    static bit prev_rx_credit;

    traffic = (cyc < traffic_cycles);
    traffic_now = traffic;

    // reset, mid-traffic too
    if (reset_at != 0 && cyc == reset_at) begin
      in_reset = 1'b1;
      reset_start = cyc;
      reset_release_at = cyc + 4 + urand(4);
      cover_hit("mid_traffic_reset");
    end
    if (in_reset) begin
      if (rx_crd_valid || err.valid || fab_meta.valid || turn_msg.valid || rx_flit)
        if (cyc > reset_start) fail("output valid while in reset");
      rst_n = (cyc >= reset_release_at) ? 1'b1 : 1'b0;
      if (cyc >= reset_release_at) begin
        in_reset = 1'b0;
        link_target = 1'b0;
        reload_left = ROUTE_ENTRIES;
        link_up_at = cyc + ROUTE_ENTRIES + 3 + urand(5);
      end
      reset_model();
      link_hist[cyc] = 1'b0;
      link_up = 1'b0;
      rx_valid = 1'b0;
      alloc_gnt = '0;
      foreach (depart[p]) depart[p] = '0;
      coh_rel = '0;
      coh_op_ready = 1'b0;
      coh_lkp_ready = '0;
      tick_cum[cyc] = (cyc > 0) ? tick_cum[cyc-1] : 0;
      tick = 1'b0;
      sent_v[cyc] = -1;
      prev_rx_valid = 1'b0;
      return;
    end

    // freed flits become returnable
    for (int i = pend_free_v.size() - 1; i >= 0; i--) begin
      if (pend_free_at[i] <= cyc) begin
        pend_ready[pend_free_v[i]]++;
        pend_free_v.delete(i);
        pend_free_at.delete(i);
      end
    end

    // credits
    just_returned_valid = rx_crd_valid;
    just_returned = rx_crd;
    if (rx_crd_valid && trace) $display("trace %0d: credit %p", cyc, rx_crd);
    if (rx_crd_valid) check_credit(rx_crd);
    else if (link_hist[cyc-1] && owed_total() != 0)
      fail($sformatf("%0d credits owed with the link up but none returned", owed_total()));

    check_outputs();
    resolve_timeouts();
    check_requests();

    // link schedule
    if (link_toggle != 0 && cyc == link_change_at) begin
      link_target = !link_target;
      link_change_at = cyc + link_toggle / 2 + urand(link_toggle);
    end
    if (link_up_at != 0 && cyc == link_up_at) begin
      link_target = 1'b1;
      link_up_at = 0;
    end
    if (!traffic) link_target = 1'b1;
    if (reload_left != 0) link_target = 1'b0;
    link_hist[cyc] = link_target;
    near_link_change = (link_toggle != 0 && link_change_at - cyc <= 4 && traffic) ||
                       (link_up_at != 0 && link_up_at - cyc <= 4) ||
                       (cyc >= 2 && link_hist[cyc-1] != link_hist[cyc]) ||
                       (cyc >= 3 && link_hist[cyc-2] != link_hist[cyc]);

    // tick and CSRs
    tick_cum[cyc] = (cyc > 0 ? tick_cum[cyc-1] : 0);
    tick = (cyc % TICK_CYCLES == 7);
    if (tick) tick_cum[cyc]++;

    // route table and egress credit figures. A table write is presented a
    // cycle before the table changes, as the register block does. The unit's
    // copy comes out of reset empty, so the whole table is written again
    // before the link comes up.
    if (route_we) route_table[route_index] = route_entry;
    route_we = 1'b0;
    if (reload_left != 0) begin
      route_we = 1'b1;
      route_index = NODE_W'(ROUTE_ENTRIES - reload_left);
      route_entry = route_table[ROUTE_ENTRIES-reload_left];
      reload_left--;
    end else if (chance(p_route_change)) begin
      int dst;
      dst = urand(ROUTE_ENTRIES);
      if (p_ordered != 0 && frozen_routes == 0 && chance(700)) dst = ord_dst[urand(ord_dst.size())];
      if (dst >= frozen_routes) begin
        route_we = 1'b1;
        route_index = NODE_W'(dst);
        route_entry = rand_route(dst);
      end
    end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < NUM_CLASSES; c++)
        if (chance(100)) egr_credit[p][c] = 6'(chance(100) ? urand(64) : urand(4));

    // allocator stand-in and error-response sink
    if (grant_phase != 0) begin
      grant_phase_count++;
      if (grant_phase_count >= grant_phase) begin
        grant_phase_count = 0;
        grant_stall = traffic ? !grant_stall : 1'b0;
      end
    end
    if (!traffic) grant_stall = 1'b0;
    if (reg_grant) begin
      gnt = gnt_next;
      gnt_arriving_msg = gnt_next_msg;
      gnt_next = pick_grant_reg(gnt);
    end else begin
      gnt = pick_grant();
    end
    turn_ready = traffic ? chance(p_turn_ready) : chance(700);

    // model of this cycle
    if (trace && turn_msg.valid) $display("trace %0d: turn_msg ready %0b hdr %h", cyc, turn_ready, turn_msg.hdr);
    if (trace && err.valid) $display("trace %0d: err type %0d hdr %h", cyc, err.etype, err.hdr);
    if (turn_msg.valid && turn_ready) begin
      for (int list = 0; list < 2; list++) begin
        int index;
        index = resp_find(list);
        if (index >= 0) begin
          msg_c msg;
          msg = resp_q[list][index];
          resp_q[list].delete(index);
          msg.need_resp = 1'b0;
          release_if_done(msg);
          break;
        end
      end
    end
    prev_turn = turn_msg;
    prev_turn_ready = turn_ready;
    if (tick) tick_model_pre(gnt);
    if (gnt.valid) apply_grant(gnt);
    if (link_hist[cyc-1] && !link_hist[cyc]) link_down_model();
    if (tick) tick_model(gnt);
    if (FILTER) begin
      if (cyc % 500 == 0) begin
        lookup_stall = traffic && chance(400);
        stall_slice = urand(NUM_SLICES);
      end
      op_model();
    end
    dom_fold();
    snap_held();
    rx_job_now = 1'b0;
    rx_pushed = null;
    if (prev_rx_valid) rx_model(cyc - 1, prev_rx_data, prev_rx_side, prev_rx_credit);
    release_model();
    if (FILTER) release_drive();

    // departures of this cycle, with unrelated ones from other sources
    foreach (depart[p]) depart[p] = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (depart_plan.exists(longint'(cyc) * MAX_PORTS + p)) begin
        depart[p] = depart_plan[longint'(cyc) * MAX_PORTS + p];
        depart_plan.delete(longint'(cyc) * MAX_PORTS + p);
      end
    end
    if (chance(100)) begin
      int p;
      p = urand(NUM_PORTS);
      if (!depart[p].valid) begin
        depart[p] = depart_t'({rnd32(), rnd32(), rnd32(), rnd32(), rnd32()});
        depart[p].valid = 1'b1;
        if (depart[p].src_port == PORT_W'(PORT_ID)) depart[p].hdr.ordered = 1'b0;
      end
    end

    // new messages
    if (traffic) begin
      for (int v = 0; v < NUM_VCS; v++)
        if (send_q[v].size() == 0 && chance(p_new_msg)) gen_message(v);
    end

    // rx flit of this cycle
    send = 1'b0;
    sent_v[cyc] = -1;
    if (!near_link_change && link_hist[cyc] && chance(p_send)) begin
      send = sender_pick(flit, flit_credit);
    end
    if (!send && traffic && !near_link_change && VCS_PER_CLASS < 4 && chance(p_badvc)) begin
      flit = new;
      flit.data = rand_flit();
      flit.side = side_t'(rnd32());
      flit.side.vc = VC_W'(VCS_PER_CLASS + urand(4 - VCS_PER_CLASS));
      flit_credit = 1'b0;
      send = 1'b1;
    end
    if (!send && traffic && !near_link_change && !link_hist[cyc] && chance(50)) begin
      flit = new;
      flit.data = rand_flit();
      flit.side = side_t'(rnd32());
      flit.side.pool = pool_e'(urand(3));
      flit_credit = 1'b0;
      send = 1'b1;
    end
    if (send && int'(flit.side.vc) < VCS_PER_CLASS && link_hist[cyc]) begin
      send_busy[int'(flit.side.cls) * VCS_PER_CLASS + int'(flit.side.vc)] = !flit.side.last;
    end
    if (send && flit_credit) begin
      int v;
      v = int'(flit.side.cls) * VCS_PER_CLASS + int'(flit.side.vc);
      case (flit.side.pool)
        POOL_DED: held_ded[v]--;
        POOL_PROT: held_prot--;
        default: held_gen--;
      endcase
      charged[v][flit.side.pool]++;
      sent_v[cyc] = v;
      sent_p[cyc] = flit.side.pool;
    end
    prev_rx_valid = send;
    if (send) begin
      prev_rx_data = flit.data;
      prev_rx_side = flit.side;
      prev_rx_credit = flit_credit;
    end

    // cover points
    if (stored_flits >= IBUF_DEPTH) cover_hit("buffer_full");
    if (link_hist[cyc] && held_prot == 0 && held_gen == 0 && owed_total() == 0) begin
      bit none;
      none = 1'b1;
      for (int v = 0; v < NUM_VCS; v++) if (held_ded[v] != 0) none = 1'b0;
      if (none) cover_hit("pools_exhausted");
    end

    // drive the DUT
    link_up = link_hist[cyc];
    rx_valid = send;
    rx_data = send ? flit.data : rand_flit();
    rx_side = send ? flit.side : side_t'(rnd32());
    alloc_gnt = gnt;
  endtask

  function automatic bit drained();
    if (pend_free_v.size() != 0 || flex_q.size() != 0 || fab_exp.size() != 0) return 1'b0;
    if (resp_q[0].size() != 0 || resp_q[1].size() != 0 || exact_evt.size() != 0) return 1'b0;
    for (int q = 0; q < NUM_VOQS; q++) if (voq[q].size() != 0) return 1'b0;
    if (wait_list[0].size() != 0 || wait_list[1].size() != 0) return 1'b0;
    if (op_other_q.size() != 0 || op_lookup_q.size() != 0 || held_msgs.size() != 0) return 1'b0;
    if (link_due.size() != 0) return 1'b0;
    for (int v = 0; v < NUM_VCS; v++) begin
      if (send_q[v].size() != 0 || vc_state[v] != VC_IDLE) return 1'b0;
      if (held_ded[v] != 1) return 1'b0;
    end
    return held_prot == PROT_CREDITS && held_gen == GEN_CREDITS;
  endfunction

  function automatic void report_leftovers();
    for (int c = 0; c < 2; c++)
      if (wait_list[c].size() != 0) $display("  wait queue %0d still holds %0d messages", c, wait_list[c].size());
    $display("  operations expected: %0d other, %0d Lookups; %0d held", op_other_q.size(),
             op_lookup_q.size(), held_msgs.size());
    for (int q = 0; q < NUM_VOQS; q++)
      if (voq[q].size() != 0)
        $display("  VOQ (class %0d, egress %0d) still holds %0d messages", q / NUM_PORTS,
                 q % NUM_PORTS, voq[q].size());
    foreach (flex_q[i]) $display("  event type %0d not seen, hdr %h", flex_q[i].etype, flex_q[i].hdr);
    for (int l = 0; l < 2; l++)
      foreach (resp_q[l][i]) $display("  response of list %0d not seen: %h", l, resp_q[l][i].resp.hdr);
    for (int v = 0; v < NUM_VCS; v++)
      $display("  VC %0d: held %0d charged %0d/%0d/%0d pending %0d uncertain %0d locked %0d owed %0d",
               v, held_ded[v], charged[v][0], charged[v][1], charged[v][2], pend_ready[v],
               uncertain[v], locked[v], owed_ded[v]);
    $display("  protected held %0d owed %0d, general held %0d owed %0d", held_prot, owed_prot,
             held_gen, owed_gen);
  endfunction

  // Main loop
  initial begin
    int drain_start;
    int idle_after;
    if (!$value$plusargs("test=%s", test_name)) test_name = "ing_basic";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed) * 64'd2654435761;
    if (rng_state == 0) rng_state = 1;
    configure();
    $display("%s: seed %0d, %0d ports, %0d VCs per class, %0d-bit flits, port %0d", test_name, seed,
             NUM_PORTS, VCS_PER_CLASS, FLIT_W, PORT_ID);

    csr = '0;
    csr.age_limit = 8'(age_limit);
    csr.head_timeout = 16'(head_timeout);
    csr.trk_timeout = 16'h1000;
    csr.class_weight = {4{8'd4}};
    coh_op_ready = 1'b1;
    coh_lkp_ready = '1;
    coh_rel = '0;
    for (int d = 0; d < ROUTE_ENTRIES; d++) route_table[d] = rand_route(d);
    route_we = 1'b0;
    route_index = '0;
    route_entry = '0;
    reload_left = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int c = 0; c < NUM_CLASSES; c++) egr_credit[p][c] = 6'(urand(8));
    link_up = 1'b0;
    rx_valid = 1'b0;
    rx_data = '0;
    rx_side = '0;
    alloc_gnt = '0;
    foreach (depart[p]) depart[p] = '0;
    turn_ready = 1'b0;
    tick = 1'b0;
    rst_n = 1'b0;
    in_reset = 1'b1;
    reset_release_at = 3;
    link_target = 1'b0;
    link_change_at = 1000;
    errors = 0;
    msg_count = 0;
    grant_phase_count = 0;
    grant_stall = 1'b0;
    reset_model();

    cyc = 0;
    drain_start = -1;
    idle_after = -1;
    forever begin
      @(negedge clk);
      step();
      if (reg_grant && !in_reset) begin
        #1;
        check_fabric();
      end
      if (cyc >= traffic_cycles && !in_reset) begin
        if (drain_start < 0) drain_start = cyc;
        if (idle_after < 0 && drained()) idle_after = cyc;
        if (idle_after >= 0 && cyc >= idle_after + 100) begin
          if (!drained()) fail("activity after the unit had drained");
          finish_test();
        end
        if (cyc >= drain_start + DRAIN_LIMIT) begin
          fail($sformatf("watchdog: not drained %0d cycles after traffic stopped", DRAIN_LIMIT));
          report_leftovers();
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
