// Coherent devices, the filter's expected outputs and the sharer-bit checker

typedef enum int {
  CL_I,
  CL_S,
  CL_E,
  CL_M,
  CL_IS_D,
  CL_IM_D,
  CL_SM_D,
  CL_SI_A,
  CL_MI_A
} coh_state_e;

// Requests to flip stored bits of a filter row, taken by the bank probes
class csw_sf_inject;
  static int               slice_q[$];
  static int               sub_q[$];
  static int               row_q[$];
  static logic [2047:0]    mask_q[$];

  // One or two bits of every way of the row of a set
  static function void flip(csw_cfg cfg, int slice, int set, int flips);
    int          sets = cfg.sf_entries / NUM_SLICES / SF_WAYS;
    int          set_w = $clog2(sets);
    int          data = 1 + (ADDR_W - SLICE_W - set_w) + cfg.num_agents + SF_RANK_W;
    int          parity = 0;
    int          way_w;
    logic [2047:0] mask = '0;
    while ((1 << parity) < data + parity + 1) parity++;
    way_w = data + parity + 1;
    for (int w = 0; w < SF_WAYS; w++) begin
      for (int f = 0; f < flips; f++) mask[w*way_w+3+7*f] = 1'b1;
    end
    slice_q.push_back(slice);
    sub_q.push_back(set & 1);
    row_q.push_back(set >> 1);
    mask_q.push_back(mask);
  endfunction
endclass

typedef enum int {
  PASS_UPDATE,
  PASS_SNOOP,
  PASS_LOOKUP
} pass_kind_e;

// Operations each slice core took from its three queues, with the cycle,
// recorded by the pass probes while enabled
class csw_sf_passes;
  static bit         enabled;
  static longint     start_q[NUM_SLICES][$];
  static pass_kind_e kind_q[NUM_SLICES][$];
  static logic [ADDR_W-1:0] addr_q[NUM_SLICES][$];
  static longint     idle_q[NUM_SLICES][$];
  static int         more_than_one;
  static longint     now;

  static function void seen(int slice, longint cycle, pass_kind_e kind, logic [ADDR_W-1:0] addr);
    if (start_q[slice].size() > 0 && start_q[slice][$] == cycle) more_than_one++;
    start_q[slice].push_back(cycle);
    kind_q[slice].push_back(kind);
    addr_q[slice].push_back(addr);
  endfunction

  static function void waited(int slice, longint cycle);
    idle_q[slice].push_back(cycle);
  endfunction

  static function void clear();
    for (int s = 0; s < NUM_SLICES; s++) begin
      start_q[s].delete();
      kind_q[s].delete();
      addr_q[s].delete();
      idle_q[s].delete();
    end
    more_than_one = 0;
  endfunction
endclass

typedef class csw_coh_agent;
typedef class csw_coh_home;

// A home snoop to the broadcast ID and the copies and responses it caused
class csw_coh_snoop;
  hdr_t                hdr;
  longint              cycle;
  int                  requester;
  bit [MAX_AGENTS-1:0] configured;
  bit [MAX_AGENTS-1:0] copies;
  bit [MAX_AGENTS-1:0] flt;
  bit [MAX_AGENTS-1:0] err;
  bit                  flt_seen;
  bit                  closed;
  longint              closed_at;
  bit                  bcast_known;
  bit                  filter_known;
endclass

// What the testbench knows of one line
class csw_coh_line;
  logic [ADDR_W-1:0]   addr;
  line_t               value;
  longint              hist_at[$];
  line_t               hist_val[$];
  // Agents whose sharer bit may be set, and when each last stopped being so
  bit [MAX_AGENTS-1:0] may;
  longint              cleared_at[MAX_AGENTS];
  bit [MAX_AGENTS-1:0] ever;
endclass

// Filter expectations: agent table, filter mode, snoop multicast and the
// line values every agent must agree on
class csw_coh;
  csw_env env;
  csw_cfg cfg;

  int  agent_node[MAX_AGENTS];
  int  agent_port[MAX_AGENTS];
  bit  agent_valid[MAX_AGENTS];

  // Broadcast mode as software and errors set it. While the mode is not
  // known, copies are only checked against the agent table.
  bit  bcast;
  bit  mode_known;
  // A mode change reaches the slices a few cycles after the register write,
  // and a snoop parked in a slice may be processed long after it arrived, so
  // snoops open at a change or arriving just after it may see either mode
  longint mode_settled_at;
  bit  allow_trk_timeout;
  int  trk_errors;
  int  bi_snoops;
  int  bi_responses;
  int  copies_seen;
  int  flt_seen;
  int  invariant_checks;

  csw_coh_snoop snoops[$];
  csw_coh_line  lines[logic [ADDR_W-1:0]];
  csw_coh_agent agents[$];
  csw_coh_home  homes[$];
  int           home_map[logic [ADDR_W-1:0]];

  function new(csw_env e);
    env = e;
    cfg = e.cfg;
    on_reset();
  endfunction

  // Switch reset: empty agent table, broadcast mode, filter swept
  function void on_reset();
    foreach (agent_valid[a]) begin
      agent_valid[a] = 1'b0;
      agent_node[a] = 0;
      agent_port[a] = 0;
    end
    bcast = 1'b1;
    mode_known = 1'b1;
    foreach (snoops[i]) snoops[i].closed = 1'b1;
    snoops.delete();
    foreach (lines[addr]) begin
      lines[addr].may = '0;
      lines[addr].ever = '0;
    end
  endfunction

  // Dirty lines held by agents are lost with their reset, so the value every
  // agent must see again is the one in memory
  function void after_agent_reset(longint cycle);
    foreach (lines[addr]) begin
      line_t value = lines[addr].value;
      foreach (homes[h]) if (homes[h].mem.exists(addr)) value = homes[h].mem[addr];
      set_value(addr, value, cycle);
    end
  endfunction

  // Agent table and filter control written over APB
  function void on_apb_write(int addr, logic [31:0] data, longint cycle);
    if (addr >= env.reg_agent[0] && addr <= env.reg_agent[MAX_AGENTS-1] &&
        ((addr - env.reg_agent[0]) % 4) == 0) begin
      int a = (addr - env.reg_agent[0]) / 4;
      if (a >= cfg.num_agents) return;
      agent_node[a] = int'(data[5:0]);
      agent_port[a] = int'(data[12:8]);
      agent_valid[a] = data[31];
    end else if (addr == env.reg_sf_ctrl) begin
      // A sweep also enters broadcast mode
      bit now = data[0] | data[1];
      if (now != bcast) mode_change(cycle);
      bcast = now;
      if (data[1]) swept(cycle);
    end
  endfunction

  // A sweep forgets every line tracked before the write. A line that an
  // agent holds settled was looked up before the write, so its bit is gone;
  // a read still in flight may be looked up after the sweep and keeps it.
  function void swept(longint cycle);
    foreach (lines[addr]) begin
      for (int a = 0; a < cfg.num_agents; a++) begin
        csw_coh_agent m = agent_valid[a] ? model_of(a) : null;
        if (m != null && !(m.state_of(addr) inside {CL_I, CL_S, CL_E, CL_M})) continue;
        if (!lines[addr].may[a]) continue;
        lines[addr].may[a] = 1'b0;
        lines[addr].cleared_at[a] = cycle;
      end
    end
  endfunction

  function void mode_change(longint cycle);
    mode_settled_at = cycle + 32;
    foreach (snoops[i]) begin
      snoops[i].bcast_known = 1'b0;
      snoops[i].filter_known = 1'b0;
    end
  endfunction

  function bit [MAX_AGENTS-1:0] configured();
    bit [MAX_AGENTS-1:0] mask = '0;
    for (int a = 0; a < cfg.num_agents; a++) mask[a] = agent_valid[a] && agent_port[a] < cfg.num_ports;
    return mask;
  endfunction

  function int agent_of_node(int node);
    for (int a = 0; a < cfg.num_agents; a++) begin
      if (agent_valid[a] && agent_port[a] < cfg.num_ports && agent_node[a] == node) return a;
    end
    return -1;
  endfunction

  function csw_coh_agent model_of(int a);
    foreach (agents[i]) if (agents[i].node == agent_node[a]) return agents[i];
    return null;
  endfunction

  // Lines, their values and the sharer bounds
  function line_t initial_value(logic [ADDR_W-1:0] addr);
    line_t value;
    for (int w = 0; w < LINE_BITS / 64; w++) value[w*64+:64] = {24'hC0DE00, addr} ^ (64'(w) << 56);
    return value;
  endfunction

  function csw_coh_line line(logic [ADDR_W-1:0] addr);
    if (!lines.exists(addr)) begin
      csw_coh_line l = new();
      l.addr = addr;
      l.value = initial_value(addr);
      l.hist_at.push_back(0);
      l.hist_val.push_back(l.value);
      foreach (l.cleared_at[a]) l.cleared_at[a] = -1;
      lines[addr] = l;
    end
    return lines[addr];
  endfunction

  function void set_value(logic [ADDR_W-1:0] addr, line_t value, longint cycle);
    csw_coh_line l = line(addr);
    l.value = value;
    l.hist_at.push_back(cycle);
    l.hist_val.push_back(value);
    if (l.hist_at.size() > 64) begin
      void'(l.hist_at.pop_front());
      void'(l.hist_val.pop_front());
    end
  endfunction

  // A value that was current at some point from the given cycle on
  function bit value_since(logic [ADDR_W-1:0] addr, line_t value, longint since);
    csw_coh_line l = line(addr);
    for (int i = l.hist_at.size() - 1; i >= 0; i--) begin
      if (l.hist_val[i] == value) return 1'b1;
      if (l.hist_at[i] <= since) break;
    end
    return 1'b0;
  endfunction

  function void may_set(logic [ADDR_W-1:0] addr, int node);
    int a = agent_of_node(node);
    csw_coh_line l = line(addr);
    if (a < 0) return;
    l.may[a] = 1'b1;
    l.ever[a] = 1'b1;
  endfunction

  function void may_clear(logic [ADDR_W-1:0] addr, int node, longint cycle);
    int a = agent_of_node(node);
    csw_coh_line l = line(addr);
    if (a < 0) return;
    l.may[a] = 1'b0;
    l.cleared_at[a] = cycle;
  endfunction

  // Agents holding the line, by the agent models
  function bit [MAX_AGENTS-1:0] holders(logic [ADDR_W-1:0] addr);
    bit [MAX_AGENTS-1:0] mask = '0;
    for (int a = 0; a < cfg.num_agents; a++) begin
      csw_coh_agent m;
      if (!agent_valid[a]) continue;
      m = model_of(a);
      if (m != null && m.holds(addr)) mask[a] = 1'b1;
    end
    return mask;
  endfunction

  // Single writer: no other agent may hold a line that one agent owns
  function void check_owner(logic [ADDR_W-1:0] addr, csw_coh_agent owner, bit exclusive);
    foreach (agents[i]) begin
      coh_state_e st;
      if (agents[i] == owner) continue;
      st = agents[i].state_of(addr);
      if ((exclusive && agents[i].holds(addr)) || st == CL_E || st == CL_M) begin
        csw_log::error($sformatf("coherence: %s takes line %0h %s while %s holds it in %s",
                                 owner.name, addr, exclusive ? "exclusive" : "shared",
                                 agents[i].name, st.name()));
      end
    end
  endfunction

  // A home snoop to ID 63 reached the switch with credit
  function void on_home_snoop(csw_msg msg, longint cycle);
    csw_coh_snoop s = new();
    s.hdr = msg.hdr;
    s.cycle = cycle;
    s.requester = agent_of_node(int'(msg.hdr.orig_id));
    s.configured = configured();
    s.bcast_known = mode_known && bcast && cycle >= mode_settled_at;
    s.filter_known = mode_known && !bcast && cycle >= mode_settled_at;
    if (s.configured == '0) s.closed = 1'b1;
    else snoops.push_back(s);
    // Closed snoops are kept a while for late timeout answers
    while (snoops.size() != 0 && snoops[0].closed && cycle - snoops[0].closed_at > 8192) begin
      void'(snoops.pop_front());
    end
  endfunction

  function csw_coh_snoop find_snoop(hdr_t h, int home, bit copy);
    foreach (snoops[i]) begin
      csw_coh_snoop s = snoops[i];
      if (s.closed && !copy) continue;
      if (int'(s.hdr.src_id) != home || s.hdr.txn_id != h.txn_id || s.hdr.addr != h.addr ||
          s.hdr.orig_id != h.orig_id) continue;
      if (copy && s.hdr.opcode != h.opcode) continue;
      return s;
    end
    return null;
  endfunction

  function bit [MAX_AGENTS-1:0] agent_bit(int a);
    bit [MAX_AGENTS-1:0] mask = '0;
    mask[a] = 1'b1;
    return mask;
  endfunction

  function void cover_agents(csw_coh_snoop s, bit [MAX_AGENTS-1:0] mask, string what);
    // An RSP_ERR also answers for agents whose copy left and was not answered
    bit [MAX_AGENTS-1:0] prior = (what == "RSP_ERR") ? (s.flt | s.err) : (s.copies | s.flt | s.err);
    if ((prior & mask) != '0) begin
      csw_log::error($sformatf("coherence: %s covers agents %0h already covered (%0h) for %s", what,
                               mask & prior, prior, hdr_str(s.hdr)));
    end
    if ((mask & ~s.configured) != '0) begin
      csw_log::error($sformatf("coherence: %s covers agents %0h that are not configured (%0h) for %s",
                               what, mask & ~s.configured, s.configured, hdr_str(s.hdr)));
    end
  endfunction

  // Every configured agent covered: the requester must be among the filtered
  function void close_check(csw_coh_snoop s);
    if (((s.copies | s.flt | s.err) & s.configured) != s.configured) return;
    if (!s.closed) s.closed_at = env.cycle;
    s.closed = 1'b1;
    if (s.requester >= 0 && !s.flt[s.requester]) begin
      csw_log::error($sformatf("coherence: requester agent %0d not covered by RSP_FLT for %s",
                               s.requester, hdr_str(s.hdr)));
    end
  endfunction

  // Message made by the switch on a tx port; returns 1 when it is one of the
  // filter's own
  function bit on_generated(int port, side_t side, flit_t flit[$], longint cycle);
    hdr_t h = flit[0][HDR_W-1:0];
    case (h.opcode)
      OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR: return on_copy(port, side, h, cycle);
      OP_BI_SNP:                             return on_bi_snoop(port, side, h, cycle);
      OP_RSP_FLT:                            return on_flt(port, side, h, cycle);
      OP_RSP_ERR:                            return on_rsp_err(port, side, h, cycle);
      OP_DATA_ERR:                           return on_data_err(port, side, flit, cycle);
      default:                               return 1'b0;
    endcase
  endfunction

  function bit on_copy(int port, side_t side, hdr_t h, longint cycle);
    csw_coh_snoop s;
    hdr_t         want;
    int           a = agent_of_node(int'(h.dst_id));
    csw_coh_line  l;
    if (!h.mcast) return 1'b0;
    s = find_snoop(h, int'(h.src_id), 1'b1);
    if (s == null) return 1'b0;
    copies_seen++;
    // The copy carries the slice's tag of its entry in agent_mask
    want = s.hdr;
    want.dst_id = h.dst_id;
    want.mcast = 1'b1;
    want.agent_mask = h.agent_mask;
    if (h != want) begin
      csw_log::error($sformatf("coherence: snoop copy on port %0d\n  seen     %s\n  expected %s",
                               port, hdr_str(h), hdr_str(want)));
    end
    if (side.cls != CLS_SNP) csw_log::error($sformatf("coherence: snoop copy on class %0d", side.cls));
    if (a < 0) begin
      csw_log::error($sformatf("coherence: snoop copy to node %0d, which is no configured agent: %s",
                               h.dst_id, hdr_str(h)));
      return 1'b1;
    end
    if (agent_port[a] != port) begin
      csw_log::error($sformatf("coherence: snoop copy for agent %0d on port %0d, its port is %0d",
                               a, port, agent_port[a]));
    end
    if (a == s.requester) begin
      csw_log::error($sformatf("coherence: snoop copy sent to its own requester %0d: %s", a,
                               hdr_str(h)));
    end
    l = line(h.addr);
    if (s.filter_known && !l.may[a] && l.cleared_at[a] < s.cycle) begin
      csw_log::error($sformatf("coherence: snoop copy to agent %0d, whose sharer bit cannot be set for line %0h",
                               a, h.addr));
    end
    if (s.copies[a]) begin
      csw_log::error($sformatf("coherence: second snoop copy to agent %0d: %s", a, hdr_str(h)));
      return 1'b1;
    end
    cover_agents(s, agent_bit(a), "snoop copy");
    s.copies[a] = 1'b1;
    close_check(s);
    return 1'b1;
  endfunction

  function bit on_bi_snoop(int port, side_t side, hdr_t h, longint cycle);
    int          a = agent_of_node(int'(h.dst_id));
    csw_coh_line l = line(h.addr);
    bi_snoops++;
    if (h.src_id != NODE_SWITCH || h.len != 0 || side.cls != CLS_SNP) begin
      csw_log::error($sformatf("coherence: BI_SNP on port %0d with a bad header: %s", port,
                               hdr_str(h)));
    end
    if (a < 0 || agent_port[a] != port) begin
      csw_log::error($sformatf("coherence: BI_SNP on port %0d to node %0d, which is no agent there",
                               port, h.dst_id));
    end else if (!l.ever[a]) begin
      csw_log::error($sformatf("coherence: BI_SNP to agent %0d for line %0h, which it never read",
                               a, h.addr));
    end
    return 1'b1;
  endfunction

  function bit on_flt(int port, side_t side, hdr_t h, longint cycle);
    csw_coh_snoop        s = find_snoop(h, int'(h.dst_id), 1'b0);
    hdr_t                want;
    bit [MAX_AGENTS-1:0] held;
    if (s == null) begin
      csw_log::error($sformatf("coherence: RSP_FLT on port %0d for no open home snoop: %s", port,
                               hdr_str(h)));
      return 1'b1;
    end
    flt_seen++;
    want = '0;
    want.opcode = OP_RSP_FLT;
    want.dst_id = s.hdr.src_id;
    want.src_id = NODE_SWITCH;
    want.txn_id = s.hdr.txn_id;
    want.addr = s.hdr.addr;
    want.orig_id = s.hdr.orig_id;
    want.agent_mask = h.agent_mask;
    if (h != want || side.cls != CLS_RSP) begin
      csw_log::error($sformatf("coherence: RSP_FLT on port %0d class %0d\n  seen     %s\n  expected %s",
                               port, side.cls, hdr_str(h), hdr_str(want)));
    end
    if (s.flt_seen) csw_log::error($sformatf("coherence: second RSP_FLT for %s", hdr_str(s.hdr)));
    if (!env.model.route_has(int'(h.dst_id), port)) begin
      csw_log::error($sformatf("coherence: RSP_FLT for home %0d on port %0d, not a route candidate",
                               h.dst_id, port));
    end
    if (s.bcast_known) begin
      bit [MAX_AGENTS-1:0] only = '0;
      if (s.requester >= 0) only[s.requester] = 1'b1;
      if (h.agent_mask != only) begin
        csw_log::error($sformatf("coherence: RSP_FLT in broadcast mode covers %0h, expected the requester only (%0h): %s",
                                 h.agent_mask, only, hdr_str(h)));
      end
    end

    // Sharer-bit invariant: an agent the filter answers for holds nothing
    invariant_checks++;
    held = holders(h.addr) & h.agent_mask;
    if (s.requester >= 0) held[s.requester] = 1'b0;
    if (held != '0) begin
      for (int a = 0; a < cfg.num_agents; a++) begin
        if (held[a]) begin
          csw_log::error($sformatf("sharer-bit invariant: agent %0d holds line %0h in %s, but RSP_FLT answers for it (%s)",
                                   a, h.addr, model_of(a).state_of(h.addr).name(), hdr_str(s.hdr)));
        end
      end
    end
    s.flt_seen = 1'b1;
    cover_agents(s, h.agent_mask, "RSP_FLT");
    s.flt |= h.agent_mask;
    close_check(s);
    return 1'b1;
  endfunction

  // A timeout answers for agents whose copy left and was not answered, so
  // the snoop may already count as covered by its copies
  function bit on_rsp_err(int port, side_t side, hdr_t h, longint cycle);
    csw_coh_snoop s;
    if (h.src_id != NODE_SWITCH || h.status != ST_TIMEOUT) return 1'b0;
    s = find_snoop(h, int'(h.dst_id), 1'b0);
    if (s == null) begin
      foreach (snoops[i]) begin
        if (int'(snoops[i].hdr.src_id) == int'(h.dst_id) && snoops[i].hdr.txn_id == h.txn_id &&
            snoops[i].hdr.addr == h.addr && snoops[i].hdr.orig_id == h.orig_id) s = snoops[i];
      end
    end
    if (s == null) return 1'b0;
    if (!allow_trk_timeout) begin
      csw_log::error($sformatf("coherence: tracker timeout answer with no timeout expected: %s",
                               hdr_str(h)));
    end
    trk_errors++;
    cover_agents(s, h.agent_mask, "RSP_ERR");
    s.err |= h.agent_mask;
    close_check(s);
    return 1'b1;
  endfunction

  function bit on_data_err(int port, side_t side, flit_t flit[$], longint cycle);
    hdr_t h = flit[0][HDR_W-1:0];
    if (h.src_id != NODE_SWITCH || h.status != ST_TIMEOUT) return 1'b0;
    if (agent_of_node(int'(h.dst_id)) < 0) return 1'b0;
    if (!allow_trk_timeout) begin
      csw_log::error($sformatf("coherence: read answered by the switch with no timeout expected: %s",
                               hdr_str(h)));
    end
    if (h.len != cfg.line_flits || flit.size() != cfg.line_flits + 1) begin
      csw_log::error($sformatf("coherence: DATA_ERR of the switch with %0d flits: %s", flit.size(),
                               hdr_str(h)));
    end
    for (int f = 1; f < flit.size(); f++) begin
      if ((flit[f] & cfg.flit_mask()) != '0) begin
        csw_log::error($sformatf("coherence: DATA_ERR of the switch with payload: %s", hdr_str(h)));
        break;
      end
    end
    trk_errors++;
    return 1'b1;
  endfunction

  function int open_snoops();
    int count = 0;
    foreach (snoops[i]) if (!snoops[i].closed) count++;
    return count;
  endfunction

  // Nothing owed by the coherent devices or the filter
  function bit quiet();
    if (open_snoops() != 0) return 1'b0;
    foreach (agents[i]) begin
      if (!agents[i].dead && (agents[i].outstanding != 0 || agents[i].late_q.size() != 0)) return 1'b0;
    end
    foreach (homes[i]) if (!homes[i].dead && homes[i].busy()) return 1'b0;
    return 1'b1;
  endfunction

  function void drain_check();
    int shown = 0;
    foreach (snoops[i]) begin
      csw_coh_snoop s = snoops[i];
      if (s.closed) continue;
      shown++;
      if (shown <= 8) begin
        csw_log::error($sformatf("coherence: home snoop not covered: copies %0h RSP_FLT %0h RSP_ERR %0h of %0h: %s",
                                 s.copies, s.flt, s.err, s.configured, hdr_str(s.hdr)));
      end
    end
    foreach (agents[i]) begin
      if (!agents[i].dead && agents[i].outstanding != 0) begin
        csw_log::error($sformatf("coherence: %s still has %0d transactions open", agents[i].name,
                                 agents[i].outstanding));
      end
    end
    foreach (homes[i]) begin
      if (!homes[i].dead && homes[i].busy()) begin
        csw_log::error($sformatf("coherence: %s still has %0d transactions open", homes[i].name,
                                 homes[i].active.size()));
      end
    end
  endfunction
endclass

// Caching agent with a small cache and the whole protocol
class csw_coh_agent extends csw_device;
  int                capacity;
  int                read_own_pct;
  int                evict_pct;
  int                write_pct;
  int                upgrade_pct;
  logic [ADDR_W-1:0] pool[$];
  int                homes[$];

  coh_state_e        state[logic [ADDR_W-1:0]];
  line_t             data[logic [ADDR_W-1:0]];
  logic [ADDR_W-1:0] txn_addr[int];
  // Reads that ended in an error completion: their txn_id is not reused, and
  // a completion that still comes for one is dropped
  bit                retired[int];
  hdr_t              deferred[logic [ADDR_W-1:0]][$];
  bit                dead;
  // Snoop answers held back for this many cycles, to make them late
  int                answer_delay;
  csw_msg            late_q[$];
  int                late_port[$];
  longint            late_at[$];
  int                installs;
  int                snoops_seen;
  int                bi_seen;
  int                bi_in_upgrade;
  int                errors_seen;
  csw_msg            last_request;

  function new(csw_env e, string n, int node_id, int port_list[$], int home_ids[$]);
    super.new(e, n, node_id, port_list);
    foreach (home_ids[i]) homes.push_back(home_ids[i]);
    capacity = 4;
    read_own_pct = 40;
    evict_pct = 30;
    write_pct = 40;
    upgrade_pct = 30;
    issue_pct = 10;
    max_outstanding = 4;
  endfunction

  function int home_of(logic [ADDR_W-1:0] addr);
    int count = homes.size();
    int index = int'(addr[9:2]) % count;
    if (env.coh.home_map.exists(addr)) return env.coh.home_map[addr];
    return homes[index];
  endfunction

  function coh_state_e state_of(logic [ADDR_W-1:0] addr);
    if (!state.exists(addr)) return CL_I;
    return state[addr];
  endfunction

  function bit holds(logic [ADDR_W-1:0] addr);
    return state_of(addr) inside {CL_S, CL_E, CL_M, CL_SM_D};
  endfunction

  function int held_count();
    int count = 0;
    foreach (state[addr]) if (state[addr] != CL_I) count++;
    return count;
  endfunction

  function bit idle_now();
    return outstanding == 0;
  endfunction

  virtual function void on_reset();
    super.on_reset();
    state.delete();
    data.delete();
    txn_addr.delete();
    deferred.delete();
    late_q.delete();
    late_port.delete();
    late_at.delete();
  endfunction

  function int new_txn(logic [ADDR_W-1:0] addr);
    int txn;
    do begin
      txn = next_txn;
      next_txn = (next_txn + 1) % 4096;
    end while (txn_addr.exists(txn) || retired.exists(txn));
    txn_addr[txn] = addr;
    return txn;
  endfunction

  // Requests, each moving the line into a transient state, and ordered in
  // a domain where one is given
  function void request(opcode_e op, logic [ADDR_W-1:0] addr, int domain = -1);
    coh_state_e st = state_of(addr);
    line_t      value = '0;
    int         txn;
    case (op)
      OP_RD_SHARED: state[addr] = CL_IS_D;
      OP_RD_OWN:    state[addr] = (st == CL_S) ? CL_SM_D : CL_IM_D;
      OP_CLEAN_EVICT: state[addr] = CL_SI_A;
      OP_WRITE_BACK: begin
        state[addr] = CL_MI_A;
        value = data[addr];
      end
      default: ;
    endcase
    if (op inside {OP_RD_SHARED, OP_RD_OWN}) env.coh.may_set(addr, node);
    txn = new_txn(addr);
    outstanding++;
    last_request = protocol_msg(op, home_of(addr), addr, txn, node, GR_I, value);
    if (domain >= 0) begin
      last_request.hdr.ordered = 1'b1;
      last_request.hdr.domain = domain;
      last_request.flit[0][HDR_W-1:0] = last_request.hdr;
    end
    send(last_request);
  endfunction

  // Write back and drop every line held, as the broadcast-mode exit asks
  function void flush();
    logic [ADDR_W-1:0] addrs[$];
    foreach (state[addr]) addrs.push_back(addr);
    foreach (addrs[i]) begin
      case (state[addrs[i]])
        CL_S, CL_E: request(OP_CLEAN_EVICT, addrs[i]);
        CL_M:       request(OP_WRITE_BACK, addrs[i]);
        default: ;
      endcase
    end
  endfunction

  // Drop every settled line without a write-back or an eviction message,
  // as a cache held in reset does
  function void forget();
    logic [ADDR_W-1:0] addrs[$];
    foreach (state[addr]) if (state[addr] inside {CL_I, CL_S, CL_E, CL_M}) addrs.push_back(addr);
    foreach (addrs[i]) begin
      state.delete(addrs[i]);
      data.delete(addrs[i]);
    end
  endfunction

  function void write_line(logic [ADDR_W-1:0] addr);
    line_t value = random_line();
    env.coh.check_owner(addr, this, 1'b1);
    data[addr] = value;
    state[addr] = CL_M;
    env.coh.set_value(addr, value, env.cycle);
  endfunction

  virtual function void tick(longint cycle);
    logic [ADDR_W-1:0] addr;
    while (late_q.size() != 0 && late_at[0] <= cycle) begin
      void'(late_at.pop_front());
      send(late_q.pop_front(), late_port.pop_front());
    end
    if (!active || pool.size() == 0 || outstanding >= max_outstanding) return;
    if (!env.rng.chance(issue_pct)) return;
    addr = pool[env.rng.below(pool.size())];
    case (state_of(addr))
      CL_I: begin
        if (held_count() >= capacity) begin
          foreach (state[a]) begin
            if (state[a] inside {CL_S, CL_E}) begin
              request(OP_CLEAN_EVICT, a);
              return;
            end
            if (state[a] == CL_M) begin
              request(OP_WRITE_BACK, a);
              return;
            end
          end
          return;
        end
        request(env.rng.chance(read_own_pct) ? OP_RD_OWN : OP_RD_SHARED, addr);
      end
      CL_S: begin
        if (env.rng.chance(upgrade_pct)) request(OP_RD_OWN, addr);
        else if (env.rng.chance(evict_pct)) request(OP_CLEAN_EVICT, addr);
      end
      CL_E: begin
        if (env.rng.chance(write_pct)) write_line(addr);
        else if (env.rng.chance(evict_pct)) request(OP_CLEAN_EVICT, addr);
      end
      CL_M: begin
        if (env.rng.chance(write_pct)) write_line(addr);
        else if (env.rng.chance(evict_pct)) request(OP_WRITE_BACK, addr);
      end
      default: ;
    endcase
  endfunction

  // Link arrivals, applied in the order they arrive
  virtual function void receive(int port, side_t side, flit_t flit[$]);
    hdr_t              h = flit[0][HDR_W-1:0];
    logic [ADDR_W-1:0] addr;
    coh_state_e        st;
    received++;
    if (dead) return;
    if (h.opcode inside {OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR, OP_BI_SNP}) begin
      snoop(port, h);
      return;
    end
    if (!txn_addr.exists(int'(h.txn_id))) begin
      if (!retired.exists(int'(h.txn_id))) complain($sformatf("message for no transaction: %s", hdr_str(h)));
      return;
    end
    addr = txn_addr[int'(h.txn_id)];
    if (h.addr != addr) complain($sformatf("answer for line %0h to a request for %0h", h.addr, addr));
    txn_addr.delete(int'(h.txn_id));
    outstanding--;
    st = state_of(addr);
    case (h.opcode)
      OP_CMP_DATA: begin
        line_t value = flits_line(flit);
        if (!(st inside {CL_IS_D, CL_IM_D, CL_SM_D})) begin
          complain($sformatf("CMP_DATA for line %0h in %s", addr, st.name()));
          return;
        end
        if (value != env.coh.line(addr).value) begin
          complain($sformatf("line %0h installed with data other than the last written", addr));
        end
        installs++;
        data[addr] = value;
        if (st == CL_IS_D && h.granted == GR_S) begin
          state[addr] = CL_S;
          env.coh.check_owner(addr, this, 1'b0);
        end else if (h.granted == GR_E) begin
          state[addr] = CL_E;
          env.coh.check_owner(addr, this, 1'b1);
        end else begin
          complain($sformatf("CMP_DATA grants %0d in %s", h.granted, st.name()));
          state[addr] = CL_I;
        end
      end
      OP_DATA_ERR: begin
        errors_seen++;
        retired[int'(h.txn_id)] = 1'b1;
        state[addr] = (st == CL_SM_D) ? CL_S : CL_I;
      end
      OP_CMP, OP_CMP_ERR: begin
        if (!(st inside {CL_SI_A, CL_MI_A})) begin
          complain($sformatf("%s for line %0h in %s", op_name(h.opcode), addr, st.name()));
        end
        state[addr] = CL_I;
        env.coh.may_clear(addr, node, env.cycle);
        while (deferred.exists(addr) && deferred[addr].size() != 0) begin
          hdr_t s = deferred[addr].pop_front();
          answer(port, s, (s.opcode == OP_BI_SNP) ? OP_BI_RSP : OP_RSP_I, '0);
        end
      end
      default: complain($sformatf("unexpected %s", hdr_str(h)));
    endcase
  endfunction

  function void answer(int port, hdr_t s, opcode_e op, line_t value);
    csw_msg m = protocol_msg(op, (op == OP_BI_RSP) ? NODE_SWITCH : int'(s.src_id), s.addr,
                             int'(s.txn_id), int'(s.orig_id), GR_I, value);
    m.hdr.mcast = s.mcast;
    m.hdr.agent_mask = s.agent_mask;
    m.flit[0][HDR_W-1:0] = m.hdr;
    if (answer_delay > 0) begin
      late_q.push_back(m);
      late_port.push_back(port);
      late_at.push_back(env.cycle + answer_delay);
      return;
    end
    send(m, port);
  endfunction

  // Snoop answers by line state
  function void snoop(int port, hdr_t h);
    logic [ADDR_W-1:0] addr = h.addr;
    coh_state_e        st = state_of(addr);
    bit                bi = (h.opcode == OP_BI_SNP);
    bit                inv = (h.opcode == OP_SNP_INV);
    opcode_e           clean_i = bi ? OP_BI_RSP : OP_RSP_I;
    snoops_seen++;
    if (bi) bi_seen++;
    if (bi && st == CL_SM_D) bi_in_upgrade++;
    case (st)
      CL_I, CL_IS_D, CL_IM_D, CL_SI_A: answer(port, h, clean_i, '0);
      CL_S: begin
        if (bi || inv) begin
          state[addr] = CL_I;
          answer(port, h, clean_i, '0);
        end else begin
          answer(port, h, OP_RSP_S, '0);
        end
      end
      CL_E: begin
        state[addr] = (bi || inv) ? CL_I : CL_S;
        answer(port, h, (bi || inv) ? clean_i : OP_RSP_S, '0);
      end
      CL_M: begin
        if (bi) begin
          // Write back first, answer on its completion
          deferred[addr].push_back(h);
          request(OP_WRITE_BACK, addr);
        end else begin
          state[addr] = inv ? CL_I : CL_S;
          answer(port, h, inv ? OP_RSP_I_DATA : OP_RSP_S_DATA, data[addr]);
        end
      end
      CL_SM_D: begin
        if (bi || inv) state[addr] = CL_IM_D;
        answer(port, h, (bi || inv) ? clean_i : OP_RSP_S, '0);
      end
      CL_MI_A: deferred[addr].push_back(h);
      default: complain($sformatf("snoop in %s", st.name()));
    endcase
  endfunction
endclass

// Home agent: one snooping transaction per line, evictions at once
class csw_coh_home extends csw_device;
  line_t  mem[logic [ADDR_W-1:0]];

  typedef struct {
    hdr_t                req;
    int                  port;
    line_t               wdata;
    int                  snoop_txn;
    bit [MAX_AGENTS-1:0] covered;
    bit                  shared;
    bit                  err;
    longint              start;
  } txn_t;

  bit     dead;
  // Caching reads completed without a snoop, for streams of lines that no
  // agent holds
  bit     no_snoop;
  // Requests kept unstarted until the test lets them go, and a delay on
  // eviction completions, so that tests can order events at the home
  bit     hold_requests;
  txn_t   held[$];
  int     evict_delay;
  hdr_t   evict_q[$];
  int     evict_port[$];
  longint evict_at[$];
  txn_t   active[logic [ADDR_W-1:0]];
  txn_t   waiting[logic [ADDR_W-1:0]][$];
  int     completed;
  int     hold_cycles;
  txn_t   delayed[$];
  longint delayed_at[$];
  // Link and home latency: an arrival is taken this many cycles after it
  // left the switch, and is answered at once
  int     latency;
  int     arrive_port[$];
  side_t  arrive_side[$];
  flit_t  arrive_flit[$][$];
  longint arrive_at[$];
  int     reads_arrived;

  function new(csw_env e, string n, int node_id, int port_list[$]);
    super.new(e, n, node_id, port_list);
  endfunction

  virtual function void on_reset();
    super.on_reset();
    active.delete();
    waiting.delete();
    delayed.delete();
    delayed_at.delete();
    held.delete();
    evict_q.delete();
    evict_port.delete();
    evict_at.delete();
    arrive_port.delete();
    arrive_side.delete();
    arrive_flit.delete();
    arrive_at.delete();
  endfunction

  // Start a held request (the first one for the line when addr is given)
  function bit release_held(logic [ADDR_W-1:0] addr = '1, int src = -1);
    foreach (held[i]) begin
      if (addr != '1 && held[i].req.addr != addr) continue;
      if (src >= 0 && int'(held[i].req.src_id) != src) continue;
      accept(held[i]);
      held.delete(i);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void release_all();
    hold_requests = 1'b0;
    while (held.size() != 0) begin
      accept(held.pop_front());
    end
  endfunction

  function void accept(txn_t t);
    if (active.exists(t.req.addr)) waiting[t.req.addr].push_back(t);
    else start(t);
  endfunction

  function void evict_reply(hdr_t h, int port);
    if (evict_delay == 0) begin
      reply(OP_CMP, h, port, GR_I);
      return;
    end
    evict_q.push_back(h);
    evict_port.push_back(port);
    evict_at.push_back(env.cycle + evict_delay);
  endfunction

  function line_t read_line(logic [ADDR_W-1:0] addr);
    if (!mem.exists(addr)) mem[addr] = env.coh.initial_value(addr);
    return mem[addr];
  endfunction

  function bit busy();
    return active.size() != 0 || delayed.size() != 0 || held.size() != 0 || evict_q.size() != 0 ||
           arrive_at.size() != 0;
  endfunction

  virtual function void receive(int port, side_t side, flit_t flit[$]);
    hdr_t h = flit[0][HDR_W-1:0];
    received++;
    if (dead) return;
    if (h.opcode inside {OP_RD_SHARED, OP_RD_OWN, OP_RD_CUR, OP_WR_POSTED}) reads_arrived++;
    if (latency > 0) begin
      arrive_port.push_back(port);
      arrive_side.push_back(side);
      arrive_flit.push_back(flit);
      arrive_at.push_back(env.cycle + latency);
      return;
    end
    take(port, side, flit);
  endfunction

  function void take(int port, side_t side, flit_t flit[$]);
    hdr_t h = flit[0][HDR_W-1:0];
    case (h.opcode)
      OP_RD_SHARED, OP_RD_OWN, OP_RD_CUR, OP_WR_POSTED: begin
        txn_t t;
        t.req = h;
        t.port = port;
        t.wdata = (h.opcode == OP_WR_POSTED) ? flits_line(flit) : '0;
        if (hold_requests) held.push_back(t);
        else accept(t);
      end
      OP_CLEAN_EVICT: evict_reply(h, port);
      OP_WRITE_BACK: begin
        mem[h.addr] = flits_line(flit);
        evict_reply(h, port);
      end
      OP_RSP_I, OP_RSP_S, OP_RSP_I_DATA, OP_RSP_S_DATA: begin
        int a = env.coh.agent_of_node(int'(h.src_id));
        if (!h.mcast) complain($sformatf("snoop response without mcast: %s", hdr_str(h)));
        if (a < 0) begin
          complain($sformatf("snoop response from a node that is no agent: %s", hdr_str(h)));
          return;
        end
        if (h.opcode inside {OP_RSP_I_DATA, OP_RSP_S_DATA}) mem[h.addr] = flits_line(flit);
        covered(h, env.coh.agent_bit(a), h.opcode inside {OP_RSP_S, OP_RSP_S_DATA}, 1'b0);
      end
      OP_RSP_FLT: covered(h, h.agent_mask, 1'b0, 1'b0);
      OP_RSP_ERR: covered(h, h.agent_mask, 1'b0, 1'b1);
      default: complain($sformatf("unexpected %s", hdr_str(h)));
    endcase
  endfunction

  function void reply(opcode_e op, hdr_t req, int port, grant_e granted);
    line_t value = (op == OP_CMP_DATA) ? read_line(req.addr) : '0;
    send(protocol_msg(op, int'(req.src_id), req.addr, int'(req.txn_id), int'(req.src_id), granted,
                      value), port);
  endfunction

  function void start(txn_t t);
    opcode_e op;
    csw_msg  m;
    case (t.req.opcode)
      OP_RD_SHARED: op = OP_SNP_SHARED;
      OP_RD_CUR:    op = OP_SNP_CUR;
      default:      op = OP_SNP_INV;
    endcase
    // The snoop carries the request's txn_id, as the completion does
    t.snoop_txn = int'(t.req.txn_id);
    t.covered = '0;
    t.start = env.cycle;
    active[t.req.addr] = t;
    if (no_snoop && t.req.opcode inside {OP_RD_SHARED, OP_RD_OWN}) begin
      finish(t.req.addr);
      return;
    end
    m = protocol_msg(op, NODE_BCAST, t.req.addr, t.snoop_txn, int'(t.req.src_id), GR_I, '0);
    send(m, t.port);
    if (env.coh.configured() == '0) finish(t.req.addr);
  endfunction

  function void covered(hdr_t h, bit [MAX_AGENTS-1:0] mask, bit shared, bit err);
    txn_t t;
    if (!active.exists(h.addr) || active[h.addr].snoop_txn != int'(h.txn_id) ||
        active[h.addr].req.src_id != h.orig_id) begin
      complain($sformatf("response for no open snoop: %s", hdr_str(h)));
      return;
    end
    t = active[h.addr];
    if ((t.covered & mask) != '0) complain($sformatf("agents %0h covered twice: %s", t.covered & mask, hdr_str(h)));
    t.covered |= mask;
    t.shared |= shared;
    t.err |= err;
    active[h.addr] = t;
    if ((t.covered & env.coh.configured()) == env.coh.configured()) finish(h.addr);
  endfunction

  function void finish(logic [ADDR_W-1:0] addr);
    txn_t t = active[addr];
    active.delete(addr);
    completed++;
    if (hold_cycles > 0) begin
      delayed.push_back(t);
      delayed_at.push_back(env.cycle + hold_cycles);
    end else begin
      complete(t);
    end
    if (waiting.exists(addr) && waiting[addr].size() != 0) start(waiting[addr].pop_front());
  endfunction

  // Completion from memory, which every dirty response has updated
  function void complete(txn_t t);
    logic [ADDR_W-1:0] addr = t.req.addr;
    if (t.req.opcode != OP_WR_POSTED && !t.err && read_line(addr) != env.coh.line(addr).value) begin
      complain($sformatf("line %0h: memory is stale when %s completes", addr,
                         op_name(t.req.opcode)));
    end
    case (t.req.opcode)
      OP_RD_SHARED: reply(t.err ? OP_DATA_ERR : OP_CMP_DATA, t.req, t.port, t.shared ? GR_S : GR_E);
      OP_RD_OWN:    reply(t.err ? OP_DATA_ERR : OP_CMP_DATA, t.req, t.port, GR_E);
      OP_RD_CUR:    reply(t.err ? OP_DATA_ERR : OP_CMP_DATA, t.req, t.port, GR_I);
      default: begin
        if (!t.err) begin
          mem[addr] = t.wdata;
          env.coh.set_value(addr, t.wdata, env.cycle);
        end
      end
    endcase
  endfunction

  virtual function void tick(longint cycle);
    while (arrive_at.size() != 0 && arrive_at[0] <= cycle) begin
      flit_t flit[$] = arrive_flit.pop_front();
      void'(arrive_at.pop_front());
      take(arrive_port.pop_front(), arrive_side.pop_front(), flit);
    end
    while (evict_q.size() != 0 && evict_at[0] <= cycle) begin
      void'(evict_at.pop_front());
      reply(OP_CMP, evict_q.pop_front(), evict_port.pop_front(), GR_I);
    end
    while (delayed.size() != 0 && delayed_at[0] <= cycle) begin
      void'(delayed_at.pop_front());
      complete(delayed.pop_front());
    end
  endfunction
endclass

// Non-caching agent: current-data reads and ordered posted writes
class csw_coh_io extends csw_device;
  logic [ADDR_W-1:0] pool[$];
  int                homes[$];
  longint            txn_sent[int];
  logic [ADDR_W-1:0] txn_addr[int];
  int                write_pct;
  int                reads_done;
  csw_msg            last_issue;

  function new(csw_env e, string n, int node_id, int port_list[$], int home_ids[$]);
    super.new(e, n, node_id, port_list);
    foreach (home_ids[i]) homes.push_back(home_ids[i]);
    issue_pct = 5;
    write_pct = 50;
  endfunction

  function int home_of(logic [ADDR_W-1:0] addr);
    int count = homes.size();
    int index = int'(addr[9:2]) % count;
    if (env.coh.home_map.exists(addr)) return env.coh.home_map[addr];
    return homes[index];
  endfunction

  virtual function void on_reset();
    super.on_reset();
    txn_sent.delete();
    txn_addr.delete();
  endfunction

  function void issue(opcode_e op, logic [ADDR_W-1:0] addr);
    csw_msg m;
    int     txn = next_txn;
    next_txn = (next_txn + 1) % 4096;
    if (op == OP_WR_POSTED) begin
      m = protocol_msg(op, home_of(addr), addr, txn, node, GR_I, random_line());
      m.hdr.ordered = 1'b1;
      m.hdr.domain = home_of(addr) % 4;
      m.flit[0][HDR_W-1:0] = m.hdr;
    end else begin
      m = protocol_msg(op, home_of(addr), addr, txn, node, GR_I, '0);
      txn_sent[txn] = env.cycle;
      txn_addr[txn] = addr;
      outstanding++;
    end
    last_issue = m;
    send(m);
  endfunction

  virtual function void tick(longint cycle);
    if (!active || pool.size() == 0 || !env.rng.chance(issue_pct)) return;
    if (env.rng.chance(write_pct)) issue(OP_WR_POSTED, pool[env.rng.below(pool.size())]);
    else if (outstanding < max_outstanding) issue(OP_RD_CUR, pool[env.rng.below(pool.size())]);
  endfunction

  virtual function void receive(int port, side_t side, flit_t flit[$]);
    hdr_t h = flit[0][HDR_W-1:0];
    int   txn = int'(h.txn_id);
    received++;
    if (!txn_sent.exists(txn)) begin
      complain($sformatf("message for no transaction: %s", hdr_str(h)));
      return;
    end
    if (h.opcode == OP_CMP_DATA && !env.coh.value_since(h.addr, flits_line(flit), txn_sent[txn])) begin
      complain($sformatf("RD_CUR of line %0h returned a value that was not current during the read",
                         h.addr));
    end
    reads_done++;
    txn_sent.delete(txn);
    txn_addr.delete(txn);
    outstanding--;
  endfunction
endclass
