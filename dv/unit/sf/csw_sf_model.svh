// Atomic model of one slice core, from the coherence specification

typedef enum int {
  ENT_REQ,
  ENT_SNP,
  ENT_BI
} sf_kind_e;

class sf_entry;
  sf_kind_e            kind;
  longint              line;
  int                  requester;
  logic [TXN_W-1:0]    req_txn;
  hdr_t                snoop;
  bit                  has_snoop;
  bit [MAX_AGENTS-1:0] waiting;
  bit [MAX_AGENTS-1:0] keep;
  bit                  completed;
  bit                  own;
  bit                  expired;
  int                  dut_idx;

  function new(sf_kind_e k, longint l);
    kind = k;
    line = l;
    requester = -1;
    dut_idx = -1;
  endfunction
endclass

class sf_parked;
  coh_op_t op;
  sf_entry waits_for;
endclass

class sf_model;
  int sets;
  int agents;
  int line_flits;

  agent_cfg_t          table_cfg[MAX_AGENTS];
  bit                  bcast;
  bit [MAX_AGENTS-1:0] sharers[longint];
  longint              lru[int][$];
  sf_entry             entries[$];
  sf_parked            parked[$];

  // Expected outputs, compared with what the core did once it is idle
  slice_rel_t exp_rel[$];
  gen_msg_t   exp_gen[$];
  mc_load_t   exp_mc[$];
  sf_entry    exp_mc_entry[$];

  function new(int num_sets, int num_agents, int flits);
    sets = num_sets;
    agents = num_agents;
    line_flits = flits;
  endfunction

  function void sweep();
    sharers.delete();
    lru.delete();
  endfunction

  function int set_of(longint line);
    return int'((line >> 2) % sets);
  endfunction

  function int agent_of(int node);
    for (int a = 0; a < agents; a++) begin
      if (table_cfg[a].valid && int'(table_cfg[a].node) == node) return a;
    end
    return -1;
  endfunction

  function bit [MAX_AGENTS-1:0] configured();
    bit [MAX_AGENTS-1:0] mask = '0;
    for (int a = 0; a < agents; a++) mask[a] = table_cfg[a].valid;
    return mask;
  endfunction

  function bit present(longint line);
    return sharers.exists(line);
  endfunction

  function int req_count();
    int count = 0;
    foreach (entries[i]) if (entries[i].kind == ENT_REQ) count++;
    return count;
  endfunction

  function sf_entry find(sf_kind_e kind, longint line, int requester = -1);
    foreach (entries[i]) begin
      if (entries[i].kind != kind || entries[i].line != line) continue;
      if (kind == ENT_BI && entries[i].expired) continue;
      if (requester >= 0 && entries[i].requester != requester) continue;
      return entries[i];
    end
    return null;
  endfunction

  function bit locked(longint line);
    foreach (entries[i]) begin
      if (entries[i].line == line && !(entries[i].kind == ENT_BI && entries[i].expired)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void touch(longint line);
    int s = set_of(line);
    if (!lru.exists(s)) lru[s] = {};
    for (int i = 0; i < lru[s].size(); i++) begin
      if (lru[s][i] == line) begin
        lru[s].delete(i);
        break;
      end
    end
    lru[s].push_front(line);
  endfunction

  function void drop(longint line);
    int s = set_of(line);
    if (!lru.exists(s)) lru[s] = {};
    sharers.delete(line);
    for (int i = 0; i < lru[s].size(); i++) begin
      if (lru[s][i] == line) begin
        lru[s].delete(i);
        break;
      end
    end
  endfunction

  function void release_op(coh_op_t op, bit drop = 1'b0);
    slice_rel_t r;
    r.valid = 1'b1;
    r.drop = drop;
    r.port = op.port;
    r.slot = op.slot;
    r.gen = op.gen;
    exp_rel.push_back(r);
  endfunction

  function void park(coh_op_t op, sf_entry e);
    sf_parked p = new();
    p.op = op;
    p.waits_for = e;
    parked.push_back(p);
  endfunction

  function sf_entry open(sf_kind_e kind, longint line);
    sf_entry e = new(kind, line);
    entries.push_back(e);
    return e;
  endfunction

  function void load(hdr_t h, bit [MAX_AGENTS-1:0] targets, sf_entry e);
    mc_load_t m;
    m.valid = 1'b1;
    m.entry = '0;
    m.targets = targets;
    m.hdr = '0;
    m.hdr.opcode = h.opcode;
    m.hdr.src_id = h.src_id;
    m.hdr.txn_id = h.txn_id;
    m.hdr.addr = h.addr;
    m.hdr.orig_id = h.orig_id;
    exp_mc.push_back(m);
    exp_mc_entry.push_back(e);
  endfunction

  function void respond(opcode_e op, hdr_t snoop, bit [MAX_AGENTS-1:0] mask);
    gen_msg_t g;
    g.valid = 1'b1;
    g.cls = CLS_RSP;
    g.hdr = '0;
    g.hdr.opcode = op;
    g.hdr.dst_id = snoop.src_id;
    g.hdr.src_id = NODE_SWITCH;
    g.hdr.txn_id = snoop.txn_id;
    g.hdr.addr = snoop.addr;
    g.hdr.orig_id = snoop.orig_id;
    g.hdr.agent_mask = mask;
    if (op == OP_RSP_ERR) g.hdr.status = ST_TIMEOUT;
    exp_gen.push_back(g);
  endfunction

  // Operations
  function void lookup(coh_op_t op);
    longint  x = op.hdr.addr;
    int      a = agent_of(int'(op.hdr.src_id));
    int      s = set_of(x);
    sf_entry blocker;
    sf_entry e;
    if (a < 0) begin
      release_op(op);
      return;
    end
    blocker = find(ENT_REQ, x);
    if (blocker == null) blocker = find(ENT_BI, x);
    if (blocker == null) begin
      foreach (entries[i]) if (entries[i].line == x && entries[i].waiting[a]) blocker = entries[i];
    end
    if (blocker != null) begin
      park(op, blocker);
      return;
    end
    if (req_count() >= TRK_ENTRIES - TRK_KEPT || entries.size() >= TRK_ENTRIES) begin
      park(op, null);
      return;
    end
    if (!lru.exists(s)) lru[s] = {};
    if (!present(x) && lru[s].size() >= SF_WAYS) begin
      longint victim = -1;
      for (int i = lru[s].size() - 1; i >= 0; i--) begin
        if (!locked(lru[s][i])) begin
          victim = lru[s][i];
          break;
        end
      end
      if (victim < 0) begin
        park(op, null);
        return;
      end
      if (sharers[victim] != '0) begin
        hdr_t h = '0;
        e = open(ENT_BI, victim);
        e.waiting = sharers[victim];
        h.opcode = OP_BI_SNP;
        h.src_id = NODE_SWITCH;
        h.orig_id = NODE_SWITCH;
        h.addr = victim;
        load(h, e.waiting, e);
        park(op, e);
        return;
      end
      drop(victim);
    end
    if (!present(x)) sharers[x] = '0;
    sharers[x][a] = 1'b1;
    touch(x);
    e = open(ENT_REQ, x);
    e.requester = a;
    e.req_txn = op.hdr.txn_id;
    release_op(op);
  endfunction

  function void snoop(coh_op_t op);
    longint              x = op.hdr.addr;
    int                  r = agent_of(int'(op.hdr.orig_id));
    bit [MAX_AGENTS-1:0] targets;
    bit [MAX_AGENTS-1:0] keep = '0;
    sf_entry             e;
    e = find(ENT_BI, x);
    if (e == null) begin
      foreach (entries[i]) begin
        if (entries[i].kind == ENT_REQ && entries[i].line == x && entries[i].own &&
            !entries[i].completed) e = entries[i];
      end
    end
    if (e != null) begin
      park(op, e);
      return;
    end
    targets = bcast ? configured() : (present(x) ? sharers[x] & configured() : '0);
    if (r >= 0) targets[r] = 1'b0;
    foreach (entries[i]) begin
      if (entries[i].kind == ENT_REQ && entries[i].line == x && targets[entries[i].requester]) begin
        keep[entries[i].requester] = 1'b1;
      end
    end
    // A snoop joins only the read it serves, named by the read's txn_id
    e = (r >= 0) ? find(ENT_REQ, x, r) : null;
    if (e != null && e.req_txn != op.hdr.txn_id) e = null;
    if (e != null) begin
      e.own = 1'b1;
      e.waiting |= targets;
      e.keep |= keep;
      e.snoop = op.hdr;
      e.has_snoop = 1'b1;
    end else if (targets != '0) begin
      if (entries.size() >= TRK_ENTRIES) begin
        park(op, null);
        return;
      end
      e = open(ENT_SNP, x);
      e.waiting = targets;
      e.keep = keep;
      e.snoop = op.hdr;
      e.has_snoop = 1'b1;
    end
    if (targets != '0) load(op.hdr, targets, e);
    if ((configured() & ~targets) != '0) respond(OP_RSP_FLT, op.hdr, configured() & ~targets);
  endfunction

  // A Count is answered with a verdict: forward the held answer, or drop it
  // when no open entry waits for it
  function void count(coh_op_t op);
    longint x = op.hdr.addr;
    int     a = agent_of(int'(op.hdr.src_id));
    if (a < 0) begin
      release_op(op, 1'b1);
      return;
    end
    foreach (entries[i]) begin
      sf_entry e = entries[i];
      if (e.line != x || !e.has_snoop || !e.waiting[a]) continue;
      if (e.snoop.src_id != op.hdr.dst_id || e.snoop.txn_id != op.hdr.txn_id ||
          e.snoop.orig_id != op.hdr.orig_id) continue;
      e.waiting[a] = 1'b0;
      if (op.hdr.opcode inside {OP_RSP_I, OP_RSP_I_DATA} && !e.keep[a] &&
          find(ENT_REQ, x, a) == null && present(x)) begin
        sharers[x][a] = 1'b0;
      end
      release_op(op);
      close_check(e);
      return;
    end
    release_op(op, 1'b1);
  endfunction

  // A Complete counts only for the read it names; the snoops held behind the
  // read's own snoop retry at once
  function void complete(coh_op_t op);
    int       a = agent_of(int'(op.hdr.dst_id));
    sf_entry  e;
    sf_parked woken[$];
    if (a < 0) return;
    e = find(ENT_REQ, op.hdr.addr, a);
    if (e == null || e.req_txn != op.hdr.txn_id) return;
    e.completed = 1'b1;
    close_check(e);
    for (int i = 0; i < parked.size(); i++) begin
      if (parked[i].waits_for == e && parked[i].op.kind == COP_SNOOP) begin
        woken.push_back(parked[i]);
        parked.delete(i);
        i--;
      end
    end
    foreach (woken[i]) apply(woken[i].op);
  endfunction

  // A read whose home stayed silent past the timeout: the requester gets
  // DATA_ERR and the entry closes. The testbench calls this once it has seen
  // the timeout, since the model keeps no time.
  function void silent_home(longint line, int agent);
    sf_entry  e = find(ENT_REQ, line, agent);
    gen_msg_t g;
    if (e == null || e.own) return;
    g = '0;
    g.valid = 1'b1;
    g.cls = CLS_DAT;
    g.hdr.opcode = OP_DATA_ERR;
    g.hdr.dst_id = table_cfg[agent].node;
    g.hdr.src_id = NODE_SWITCH;
    g.hdr.txn_id = e.req_txn;
    g.hdr.addr = line;
    g.hdr.len = LEN_W'(line_flits);
    g.hdr.status = ST_TIMEOUT;
    exp_gen.push_back(g);
    e.completed = 1'b1;
    close_check(e);
  endfunction

  function void evict_done(coh_op_t op);
    int a = agent_of(int'(op.hdr.dst_id));
    if (a >= 0 && present(op.hdr.addr)) sharers[op.hdr.addr][a] = 1'b0;
    release_op(op);
  endfunction

  function void bi_response(coh_op_t op);
    int a = agent_of(int'(op.hdr.src_id));
    if (a < 0) return;
    foreach (entries[i]) begin
      sf_entry e = entries[i];
      if (e.kind != ENT_BI || e.line != op.hdr.addr || !e.waiting[a]) continue;
      if (e.dut_idx >= 0 && e.dut_idx != int'(op.hdr.txn_id[TRK_IDX_W-1:0])) continue;
      e.dut_idx = int'(op.hdr.txn_id[TRK_IDX_W-1:0]);
      e.waiting[a] = 1'b0;
      close_check(e);
      return;
    end
  endfunction

  // A copy cancelled by a timeout is no longer waited for
  function void cancel(longint line, int agent);
    foreach (entries[i]) begin
      if (entries[i].line == line && entries[i].waiting[agent]) begin
        entries[i].waiting[agent] = 1'b0;
        close_check(entries[i]);
        return;
      end
    end
  endfunction

  function void apply(coh_op_t op);
    case (op.kind)
      COP_LOOKUP:     lookup(op);
      COP_SNOOP:      snoop(op);
      COP_COUNT:      count(op);
      COP_COMPLETE:   complete(op);
      COP_EVICT_DONE: evict_done(op);
      COP_BI_RSP:     bi_response(op);
      default: ;
    endcase
  endfunction

  // Close, free a victim, and retry what waited: snoops first, then in the
  // order they parked
  function void close_check(sf_entry e);
    sf_parked woken[$];
    if (e.waiting != '0 || (e.kind == ENT_REQ && !e.completed)) return;
    foreach (entries[i]) begin
      if (entries[i] == e) begin
        entries.delete(i);
        break;
      end
    end
    if (e.kind == ENT_BI && !e.expired) drop(e.line);
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < parked.size(); i++) begin
        bit is_snoop = parked[i].op.kind == COP_SNOOP;
        if ((pass == 0) != is_snoop) continue;
        if (parked[i].waits_for == e || parked[i].waits_for == null) begin
          woken.push_back(parked[i]);
          parked.delete(i);
          i--;
        end
      end
    end
    foreach (woken[i]) apply(woken[i].op);
  endfunction
endclass
