// Reference model and scoreboard of the switch at transaction level

typedef enum int {
  OUT_DELIVER,
  OUT_GEN
} out_kind_e;

// One acceptable outcome of a message
class csw_expect;
  csw_group            grp;
  out_kind_e           kind;
  bit [MAX_PORTS-1:0]  ports;
  hdr_t                hdr;
  flit_t               flit[$];
  int                  exp_vc;
  cls_e                cls;
  longint              earliest;
  // Cycle from which a head timeout is counted
  longint              timeout_from;
  int                  err_type;
  // Ports of an ordered message are checked when it is delivered
  bit                  ordered_route;
  // An unroutable answer found after the header, logged when it is seen
  bit                  late_log;
endclass

// The outcomes of one message, of which exactly one must happen
class csw_group;
  csw_msg    msg;
  csw_expect alt[$];
  bit        armed;
  bit        done;
  bit        lost;
  bit        may_vanish;
  bit        late_ok;
  bit        ordered;
  string     dom_key;
  longint    deliver_cycle;
  int        deliver_port;

  // Ordering domain: place in the domain, and whether the message may have
  // waited for a tracker entry and so been routed later than its header
  int        seq;
  bit        may_wait;
  // At the header, an earlier message of the domain may be, or surely is,
  // routed and still in the switch
  bit        earlier_live;
  bit        surely_pinned;
  // At the header, its own domain was surely not in flight and four others
  // surely were, so it is not routed before its tail has arrived
  bit        surely_wait;
  // Its header has been presented on tx, so it has been routed
  bit        tx_seen;
  bit        unrouted_drop;
  // Egress whose credit stall may discard the message, or -1
  int        stall_port = -1;
endclass

// One ordering domain (rx port, class, domain, destination)
class csw_domain;
  int       src_port;
  int       cls;
  int       dst;
  csw_group live[$];
  int       next_seq;
  int       delivered_seq;
  int       finished_seq;
  // Tail cycle and egress of the last routed message that left or was
  // discarded; pin_port is -1 where the egress of a discarded one is unknown
  longint   drained_at;
  int       pin_port;
  // The last drain was a tail seen on tx, not a cut
  bit       drained_on_tx;
  // Headers up to this cycle may find the domain drained or still pinned,
  // because a message of it was discarded at a cycle not seen on tx
  longint   fuzzy_until;

  function new();
    fuzzy_until = -1000;
    delivered_seq = -1;
    finished_seq = -1;
    drained_at = -1000;
    pin_port = -1;
  endfunction
endclass

typedef struct {
  int     etype;
  int     port;
  bit [MAX_PORTS-1:0] alt_ports;
  bit     tx;
  bit     side_known;
  bit     precise;
  bit     hdr_known;
  hdr_t   hdr;
  longint cycle;
  // Class field of the capture: 0 for every type but the credit stall,
  // -1 where the class of a stall cannot be told
  int     cls;
} err_event_t;

typedef class csw_coh;

class csw_model;
  localparam int TRACKER_ENTRIES = 4;
  // A domain whose last tail left on tx in cycle d may still count as in
  // flight for a header in cycle d+1, as it may still be pinned for its own.
  // A message cut on tx is discarded in a cycle not seen on tx, so a drain
  // by a cut keeps one more cycle.
  localparam int WAIT_GRACE = 1;
  localparam int CUT_GRACE = 2;
  localparam int CAP_SLACK = 12;

  csw_cfg cfg;
  csw_coh coh;

  // Route table versions, each valid for headers from its cycle on
  longint      rt_from[ROUTE_ENTRIES][$];
  logic [31:0] rt_val[ROUTE_ENTRIES][$];

  csw_group  by_tag[int];
  csw_expect gen_q[MAX_PORTS][$];
  csw_domain domains[string];
  // Domains of each (rx port, class), and ordered messages that may still
  // wait in the per-class queue of their port
  csw_domain port_domains[MAX_PORTS][NUM_CLASSES][$];
  csw_group  may_wait_q[MAX_PORTS][NUM_CLASSES][$];
  // Header cycle of the latest ordered message of each (rx port, class)
  // whose header was seen on tx, or which was answered there. The queue is
  // served in order, so a message whose tail came before that header has
  // left the queue.
  longint    queue_passed[MAX_PORTS][NUM_CLASSES];

  // Error registers as the specification sets them
  int                     err_count[NUM_ERR_TYPES];
  bit [NUM_ERR_TYPES-1:0] err_status;
  bit [NUM_ERR_TYPES-1:0] irq_en;
  err_event_t             cap_events[$];
  bit                     cap_cleared;

  // Egress ports whose partner a test has stopped from returning credit,
  // so that the credit-stall timeout may discard what is routed to them,
  // with the classes that may stall at each
  bit [MAX_PORTS-1:0] stall_ports;
  bit [NUM_CLASSES-1:0] stall_cls[MAX_PORTS];

  // Timeouts are allowed only where a test sets a short head timeout
  bit allow_timeout;
  int head_timeout;
  int timeouts;

  longint rx_flits[MAX_PORTS];
  longint tx_flits[MAX_PORTS];

  int     delivered;
  int     generated;
  int     lost;
  longint last_delivery;

  function new(csw_cfg c);
    cfg = c;
    head_timeout = 16'h1000;
    reset(0);
  endfunction

  // Switch reset: every message inside is lost, registers return to reset
  function void reset(longint cycle);
    foreach (by_tag[tag]) begin
      csw_group g = by_tag[tag];
      if (!g.done) begin
        g.done = 1'b1;
        g.lost = 1'b1;
        lost++;
      end
    end
    for (int d = 0; d < ROUTE_ENTRIES; d++) begin
      rt_from[d].delete();
      rt_val[d].delete();
      rt_from[d].push_back(cycle);
      rt_val[d].push_back(32'h0);
    end
    for (int p = 0; p < MAX_PORTS; p++) begin
      gen_q[p].delete();
      rx_flits[p] = 0;
      tx_flits[p] = 0;
    end
    domains.delete();
    for (int p = 0; p < MAX_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        port_domains[p][c].delete();
        may_wait_q[p][c].delete();
        queue_passed[p][c] = -1;
      end
    end
    for (int t = 0; t < NUM_ERR_TYPES; t++) err_count[t] = 0;
    err_status = '0;
    irq_en = '0;
    cap_events.delete();
    head_timeout = 16'h1000;
    timeouts = 0;
    stall_ports = '0;
    foreach (stall_cls[p]) stall_cls[p] = '0;
  endfunction

  // Route table
  function void route_write(int dst, logic [31:0] value, longint cycle);
    int cands[$];
    rt_from[dst].push_back(cycle);
    rt_val[dst].push_back(value);

    // A message still waiting for a tracker entry is routed by the entry as
    // it is when it leaves the queue, so it may now turn out unroutable
    candidates(value, cands);
    if (cands.size() != 0) return;
    for (int p = 0; p < MAX_PORTS; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        for (int i = 0; i < may_wait_q[p][c].size(); i++) begin
          csw_group g = may_wait_q[p][c][i];
          if (!g.done && g.armed && int'(g.msg.hdr.dst_id) == dst) add_unroutable(g, 1'b1);
        end
      end
    end
  endfunction

  // Unroutable outcome of an ordered message: an error answer for a
  // request, a silent drop for data
  function void add_unroutable(csw_group g, bit late);
    csw_expect e;
    if (g.unrouted_drop) return;
    foreach (g.alt[i]) if (g.alt[i].kind == OUT_GEN && g.alt[i].err_type == ERR_UNROUTABLE) return;
    if (g.msg.side_cls == CLS_REQ) begin
      e = error_response(g.msg, ST_UNROUTABLE);
      e.late_log = late;
      add_gen(g, e);
    end else begin
      g.unrouted_drop = 1'b1;
      g.may_vanish = 1'b1;
    end
  endfunction

  function logic [31:0] route_at(int dst, longint cycle);
    logic [31:0] value = rt_val[dst][0];
    for (int i = 0; i < rt_from[dst].size(); i++) begin
      if (rt_from[dst][i] <= cycle) value = rt_val[dst][i];
    end
    return value;
  endfunction

  function logic [31:0] route_now(int dst);
    return rt_val[dst][rt_val[dst].size()-1];
  endfunction

  function bit route_has(int dst, int port);
    int ports[$];
    candidates(route_now(dst), ports);
    foreach (ports[i]) if (ports[i] == port) return 1'b1;
    return 1'b0;
  endfunction

  function int candidate_count(int dst);
    int ports[$];
    candidates(route_now(dst), ports);
    return ports.size();
  endfunction

  // Valid candidates of an entry, in candidate order
  function void candidates(logic [31:0] entry, ref int ports[$]);
    ports.delete();
    for (int i = 0; i < ROUTE_CANDS; i++) begin
      int port = int'(entry[i*PORT_W+:PORT_W]);
      if (entry[20+i] && port < cfg.num_ports) ports.push_back(port);
    end
  endfunction

  // Header checks of the specification; framing is checked at the tail
  function bit hdr_malformed(hdr_t hdr, cls_e side_cls);
    int op = int'(hdr.opcode);
    if (!op_known(op)) return 1'b1;
    if (op_class(op) != int'(side_cls)) return 1'b1;
    if (op_class(op) == CLS_DAT) begin
      if (hdr.len < 1 || hdr.len > MAX_PAYLOAD_FLITS) return 1'b1;
    end else if (hdr.len != 0) begin
      return 1'b1;
    end
    if (hdr.dst_id == NODE_SWITCH) begin
      if (!cfg.filter_present) return 1'b1;
      if (hdr.opcode != OP_BI_RSP) return 1'b1;
    end
    if (hdr.dst_id == NODE_BCAST) begin
      if (!(hdr.opcode inside {OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR})) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void log_error(int etype, int port, bit tx, bit side_known, bit precise,
                          bit hdr_known, hdr_t hdr, longint cycle,
                          bit [MAX_PORTS-1:0] alt_ports = '0, int cls = 0);
    err_event_t ev;
    if (err_count[etype] < 16'hFFFF) err_count[etype]++;
    err_status[etype] = 1'b1;
    ev.etype = etype;
    ev.port = port;
    ev.alt_ports = alt_ports;
    ev.tx = tx;
    ev.side_known = side_known;
    ev.precise = precise;
    ev.hdr_known = hdr_known;
    ev.hdr = hdr;
    ev.cycle = cycle;
    ev.cls = cls;
    cap_events.push_back(ev);
  endfunction

  // The stall of a port, seen by a test: one event with a zero header and
  // the class whose timer fired
  function void log_stall(int port, int cls, longint cycle);
    log_error(CRD_STALL_ERR, port, 1'b1, 1'b1, 1'b0, 1'b1, '0, cycle, '0, cls);
  endfunction

  // Messages of a class discarded by the stall of that class at a port,
  // those logged so far and those still to be logged once the switch drains
  function int stall_discards(int port, int cls);
    int count = 0;
    foreach (cap_events[i]) begin
      if (cap_events[i].etype == CRD_STALL_ERR && cap_events[i].port == port &&
          cap_events[i].cls == cls && cap_events[i].hdr != '0) count++;
    end
    foreach (by_tag[tag]) begin
      csw_group g = by_tag[tag];
      if (g.armed && !g.done && g.may_vanish && g.stall_port == port &&
          int'(g.msg.side_cls) == cls) count++;
    end
    return count;
  endfunction

  // A message discarded by a stalled egress, logged with its class and its
  // header as forwarded
  function void log_discard(csw_group g, longint cycle);
    hdr_t h = g.msg.hdr;
    if (g.msg.side_cls == CLS_DAT && h.poison) begin
      h.opcode = OP_DATA_ERR;
      h.status = ST_POISON;
    end
    log_error(CRD_STALL_ERR, g.stall_port, 1'b1, 1'b1, 1'b0, 1'b1, h, cycle, '0,
              int'(g.msg.side_cls));
  endfunction

  // Error response made by the switch for a message it cannot deliver
  function csw_expect error_response(csw_msg msg, int status);
    csw_expect e = new();
    hdr_t h = '0;
    h.dst_id = msg.hdr.src_id;
    h.src_id = NODE_SWITCH;
    h.txn_id = msg.hdr.txn_id;
    h.addr = msg.hdr.addr;
    h.orig_id = msg.hdr.orig_id;
    h.status = status_e'(status);
    if (msg.side_cls == CLS_REQ) begin
      if (msg.hdr.opcode == OP_CLEAN_EVICT) begin
        h.opcode = OP_CMP_ERR;
        e.cls = CLS_RSP;
      end else begin
        h.opcode = OP_DATA_ERR;
        h.len = cfg.line_flits;
        e.cls = CLS_DAT;
      end
    end else begin
      h.opcode = OP_RSP_ERR;
      h.agent_mask = cfg.all_agents();
      e.cls = CLS_RSP;
    end
    e.kind = OUT_GEN;
    e.hdr = h;
    e.ports = '0;
    e.ports[msg.src_port] = 1'b1;
    e.exp_vc = -1;
    e.err_type = (status == ST_TIMEOUT) ? ERR_HEAD_TIMEOUT : ERR_UNROUTABLE;
    for (int i = 0; i <= h.len; i++) e.flit.push_back('0);
    return e;
  endfunction

  function csw_domain domain_of(csw_msg msg, output string key);
    int cls = int'(msg.side_cls);
    key = $sformatf("%0d/%0d/%0d/%0d", msg.src_port, cls, msg.hdr.domain, msg.hdr.dst_id);
    if (!domains.exists(key)) begin
      csw_domain d = new();
      d.src_port = msg.src_port;
      d.cls = cls;
      d.dst = int'(msg.hdr.dst_id);
      domains[key] = d;
      port_domains[msg.src_port][cls].push_back(d);
    end
    return domains[key];
  endfunction

  // Domains of the port and class, other than one, that may be in flight
  // for a header in cycle h
  function int domains_in_flight(int port, int cls, csw_domain self, longint h);
    int count = 0;
    for (int i = 0; i < port_domains[port][cls].size(); i++) begin
      csw_domain d = port_domains[port][cls][i];
      int        grace = d.drained_on_tx ? WAIT_GRACE : CUT_GRACE;
      bit        busy = d.drained_at >= h - grace || d.fuzzy_until >= h;
      if (d == self) continue;
      foreach (d.live[k]) if (d.live[k].msg.hdr_cycle <= h && !unrouted_at(d.live[k], h)) busy = 1'b1;
      if (busy) count++;
    end
    return count;
  endfunction

  // A message that surely waits joins its queue only once its tail is in,
  // so until then its domain is not in flight
  function bit unrouted_at(csw_group x, longint h);
    return x.surely_wait && (x.msg.tail_cycle < 0 || x.msg.tail_cycle > h);
  endfunction

  // Domains of the port and class, other than one, that surely are in flight
  // for a header in cycle h: each holds a whole message routed at its header
  // that can only leave on tx and has not yet left
  function int domains_surely_in_flight(int port, int cls, csw_domain self, longint h);
    int count = 0;
    for (int i = 0; i < port_domains[port][cls].size(); i++) begin
      csw_domain d = port_domains[port][cls][i];
      bit        busy = 1'b0;
      if (d == self) continue;
      foreach (d.live[k]) begin
        csw_group y = d.live[k];
        bit       plain = y.armed && !y.done && !y.lost && !y.may_wait && !y.may_vanish &&
                          y.stall_port < 0 && y.alt.size() != 0 && y.msg.hdr_cycle < h;
        foreach (y.alt[a]) if (y.alt[a].kind != OUT_DELIVER) plain = 1'b0;
        if (plain) busy = 1'b1;
      end
      if (busy) count++;
    end
    return count;
  endfunction

  // A read that visits a slice and is held until the slice releases it
  function bit caching_read(csw_msg msg);
    return cfg.filter_present && msg.side_cls == CLS_REQ &&
           msg.hdr.opcode inside {OP_RD_SHARED, OP_RD_OWN};
  endfunction

  // Header sent with credit: the message is known to the switch
  function void on_header(csw_msg msg);
    csw_group g = new();
    g.msg = msg;
    msg.grp = g;
    by_tag[msg.tag] = g;
    if (msg.hdr.ordered && msg.ordered_class()) begin
      csw_domain d = domain_of(msg, g.dom_key);
      g.ordered = 1'b1;
      g.seq = d.next_seq;
      d.next_seq++;
      decide_wait(g, d);
      d.live.push_back(g);
    end
  endfunction

  // Whether an ordered message may wait for a tracker entry, decided at its
  // header as the switch does. The queue holds whole messages, so a message
  // whose tail is still to come holds up no later header.
  function void decide_wait(csw_group g, csw_domain d);
    int port = g.msg.src_port;
    int cls = int'(g.msg.side_cls);
    int waiting;
    bit held_read = 1'b0;

    // Earlier messages of the domain came on the same VC, so their tails
    // are known. One still unknown breaks the source rule and is taken as
    // possibly routed.
    foreach (d.live[i]) begin
      csw_group x = d.live[i];
      bit       deliver = !x.armed;
      bit       other = x.may_vanish || x.may_wait || !x.armed;
      foreach (x.alt[k]) begin
        if (x.alt[k].kind == OUT_DELIVER) deliver = 1'b1;
        else other = 1'b1;
      end
      if (deliver) g.earlier_live = 1'b1;
      if (deliver && !other) g.surely_pinned = 1'b1;
      if (deliver && caching_read(x.msg)) held_read = 1'b1;
    end

    // Whole messages that may still be in the queue
    for (int i = may_wait_q[port][cls].size() - 1; i >= 0; i--) begin
      csw_group x = may_wait_q[port][cls][i];
      if (x.done || x.tx_seen || x.msg.tail_cycle < queue_passed[port][cls]) begin
        may_wait_q[port][cls].delete(i);
      end
    end
    waiting = may_wait_q[port][cls].size();

    // A caching read of the domain may still be held by its slice, and the
    // requests behind it wait unrouted until its release
    if (cls == CLS_REQ && held_read) waiting++;

    g.may_wait = waiting != 0 || (!g.earlier_live &&
        domains_in_flight(port, cls, d, g.msg.hdr_cycle) >= TRACKER_ENTRIES);
    g.surely_wait = !g.earlier_live && g.msg.hdr_cycle > d.drained_at + 2 &&
        g.msg.hdr_cycle > d.fuzzy_until + 2 &&
        domains_surely_in_flight(port, cls, d, g.msg.hdr_cycle) >= TRACKER_ENTRIES;
  endfunction

  // A message that ends without being routed
  function void drop(csw_group g, longint cycle);
    g.done = 1'b1;
    close_domain(g, cycle, 1'b0, -1, 1'b1);
  endfunction

  // Poisoned data is logged at its header when the header had credit and
  // the message is not malformed or unroutable there, whatever happens to
  // the rest, so a message cut on rx or refused later is logged too
  function void log_poison_at_header(csw_msg msg, longint cycle);
    hdr_t h = msg.hdr;
    int   cands[$];
    bit [MAX_PORTS-1:0] ports = '0;
    if (msg.side_cls != CLS_DAT || !h.poison) return;
    if (msg.refused && msg.nocredit_at == 0) return;
    if (hdr_malformed(h, msg.side_cls)) return;
    if (cfg.filter_present && h.dst_id inside {NODE_SWITCH, NODE_BCAST}) return;
    candidates(route_at(int'(h.dst_id), msg.hdr_cycle), cands);
    if (cands.size() == 0) return;
    if (h.ordered && msg.ordered_class()) ports = '1;
    else foreach (cands[i]) ports[cands[i]] = 1'b1;
    log_error(ERR_POISON, msg.src_port, 1'b0, 1'b0, 1'b0, 1'b1, h, cycle, ports);
  endfunction

  // A message cut on rx by its link going down
  function void on_rx_cut(csw_msg msg, longint cycle);
    if (msg.grp == null || msg.grp.done) return;
    if (msg.side_cls == CLS_DAT && msg.hdr.poison) begin
      csw_log::note($sformatf("port %0d rx: poisoned data tag %0d cut by link down at cycle %0d",
                              msg.src_port, msg.tag, cycle));
    end
    log_poison_at_header(msg, cycle);
    mark_lost(msg.grp, cycle);
  endfunction

  // A flit of the message had no credit: it and the rest are dropped
  function void on_refused(csw_msg msg, int index, longint cycle);
    hdr_t h = msg.flit[0][HDR_W-1:0];
    if (msg.grp == null) begin
      csw_group g = new();
      g.msg = msg;
      msg.grp = g;
      by_tag[msg.tag] = g;
    end
    msg.refused = 1'b1;
    log_error(ERR_NO_CREDIT, msg.src_port, 1'b0, 1'b1, 1'b1, index == 0, h, cycle);
  endfunction

  // Tail sent: decide every outcome of the message
  function void on_tail(csw_msg msg, longint cycle);
    csw_group  g = msg.grp;
    csw_expect e;
    hdr_t      h = msg.hdr;
    int        cands[$];
    int        cls = int'(msg.side_cls);
    bit        ordered;
    bit        framing_bad;
    bit        surely_pinned;
    bit        maybe_pinned;

    if (g == null) return;
    g.armed = 1'b1;
    if (msg.refused) begin
      log_poison_at_header(msg, cycle);
      drop(g, cycle);
      return;
    end

    // Malformed header or framing
    framing_bad = (msg.last_at != int'(h.len)) || (msg.sent != msg.last_at + 1);
    if (hdr_malformed(h, msg.side_cls) || framing_bad) begin
      log_error(ERR_MALFORMED, msg.src_port, 1'b0, 1'b1, !framing_bad, 1'b1, h,
                framing_bad ? cycle : msg.hdr_cycle);
      drop(g, cycle);
      return;
    end

    // Home snoops and back-invalidate responses end in the filter, and a
    // snoop answer that comes after its entry timed out is dropped
    if (cfg.filter_present && coh != null) begin
      if (h.mcast && cls inside {CLS_RSP, CLS_DAT} && coh.allow_trk_timeout) g.late_ok = 1'b1;
      if (h.dst_id == NODE_BCAST) begin
        coh.on_home_snoop(msg, cycle);
        g.done = 1'b1;
        return;
      end
      if (h.dst_id == NODE_SWITCH) begin
        coh.bi_responses++;
        g.done = 1'b1;
        return;
      end
    end

    candidates(route_at(int'(h.dst_id), msg.hdr_cycle), cands);

    // Ordered: the domain may be pinned, or the message may wait for a
    // tracker entry and be routed by a later table. Both were decided at the
    // header, and a waiting message joins its queue now that it is whole.
    ordered = h.ordered && msg.ordered_class();
    if (ordered) begin
      csw_domain d = domains[g.dom_key];
      surely_pinned = g.surely_pinned;
      maybe_pinned = g.earlier_live || msg.hdr_cycle <= d.drained_at + 1 ||
                     msg.hdr_cycle <= d.fuzzy_until;
      if (g.may_wait) may_wait_q[msg.src_port][cls].push_back(g);
    end

    // Unroutable
    if (cands.size() == 0 && !(ordered && (maybe_pinned || g.may_wait))) begin
      log_error(ERR_UNROUTABLE, msg.src_port, 1'b0, 1'b1, 1'b1, 1'b1, h, msg.hdr_cycle + 1);
      if (cls == CLS_REQ || cls == CLS_SNP) begin
        e = error_response(msg, ST_UNROUTABLE);
        add_gen(g, e);
      end else begin
        drop(g, cycle);
      end
      return;
    end

    e = new();
    e.grp = g;
    e.kind = OUT_DELIVER;
    e.hdr = h;
    e.cls = msg.side_cls;
    e.exp_vc = -1;
    e.ports = '0;
    foreach (msg.flit[i]) e.flit.push_back(msg.flit[i]);

    if (ordered) begin
      e.ordered_route = 1'b1;
      e.ports = '1;
      e.exp_vc = int'(h.domain) % cfg.vcs_per_class;
      // Unroutable now, unless the domain turns out to be pinned. A message
      // that may wait for an entry is routed only when it leaves the queue,
      // and its domain may have drained by then.
      if (cands.size() == 0 && (!surely_pinned || g.may_wait)) add_unroutable(g, 1'b1);
      // A message that may wait is routed by the entry as it is when it
      // leaves the queue, which may be a value written before its tail
      if (g.may_wait) begin
        int dst = int'(h.dst_id);
        int later[$];
        for (int i = 0; i < rt_from[dst].size(); i++) begin
          if (rt_from[dst][i] <= msg.hdr_cycle || rt_from[dst][i] > cycle) continue;
          candidates(rt_val[dst][i], later);
          if (later.size() == 0) add_unroutable(g, 1'b1);
        end
      end
    end else begin
      foreach (cands[i]) e.ports[cands[i]] = 1'b1;
    end

    // Poisoned data is rewritten
    if (cls == CLS_DAT && h.poison) begin
      e.hdr.opcode = OP_DATA_ERR;
      e.hdr.status = ST_POISON;
      for (int i = 1; i < e.flit.size(); i++) e.flit[i] = '0;
      log_error(ERR_POISON, msg.src_port, 1'b0, 1'b0, 1'b0, 1'b1, h, cycle, e.ports);
    end
    g.alt.push_back(e);

    // A stalled class of the egress discards instead of sending
    if (stall_ports != '0) begin
      bit [MAX_PORTS-1:0] cls_ports = '0;
      int port = -1;
      foreach (stall_cls[p]) cls_ports[p] = stall_cls[p][cls];
      if (ordered) begin
        foreach (cands[i]) if (cls_ports[cands[i]]) port = cands[i];
        if (port < 0 && (maybe_pinned || g.may_wait)) port = first_port(cls_ports);
      end else begin
        port = first_port(e.ports & cls_ports);
      end
      if (port >= 0) add_stall(g, port);
    end

    // With a short head timeout the message may be discarded instead
    if (allow_timeout) begin
      if (cls == CLS_REQ || cls == CLS_SNP) begin
        csw_expect t = error_response(msg, ST_TIMEOUT);
        t.earliest = cycle + longint'(head_timeout) * TICK_CYCLES;
        t.timeout_from = cycle;
        add_gen(g, t);
      end else begin
        g.may_vanish = 1'b1;
      end
    end
  endfunction

  // A lower HEAD_TIMEOUT applies to messages already waiting, which may then
  // time out from the cycle after the write
  function void head_timeout_write(int value, longint at);
    if (value != 0) begin
      foreach (by_tag[tag]) begin
        csw_group g = by_tag[tag];
        if (g.done) continue;
        foreach (g.alt[i]) begin
          longint due;
          if (g.alt[i].kind != OUT_GEN || g.alt[i].err_type != ERR_HEAD_TIMEOUT) continue;
          due = g.alt[i].timeout_from + longint'(value) * TICK_CYCLES;
          if (due < at + 1) due = at + 1;
          if (due < g.alt[i].earliest) g.alt[i].earliest = due;
        end
      end
    end
    head_timeout = value;
  endfunction

  // Credit stall: a request or snoop discarded at the egress is answered as
  // after a head timeout and logged as a credit stall, and a response or
  // data message is dropped with its event only
  function void add_stall(csw_group g, int port);
    if (g.stall_port >= 0 || g.done) return;
    g.stall_port = port;
    // The answer is discarded without an event where its own class has
    // stalled at the source port, and that class may not have stalled yet
    if (g.msg.side_cls inside {CLS_REQ, CLS_SNP}) begin
      csw_expect t = error_response(g.msg, ST_TIMEOUT);
      t.err_type = CRD_STALL_ERR;
      add_gen(g, t);
      if (stall_cls[g.msg.src_port][int'(t.cls)]) g.may_vanish = 1'b1;
    end else begin
      g.may_vanish = 1'b1;
    end
  endfunction

  // From now on the partner of the port returns no credit in the given
  // classes. Every message of those classes that may still leave on it may
  // be discarded instead.
  function void arm_stall(int port, bit [NUM_CLASSES-1:0] classes = '1);
    stall_ports[port] = 1'b1;
    stall_cls[port] |= classes;
    foreach (by_tag[tag]) begin
      csw_group  g = by_tag[tag];
      bit        hit = 1'b0;
      if (!g.armed || g.done) continue;
      if (!stall_cls[port][int'(g.msg.side_cls)]) continue;
      foreach (g.alt[i]) begin
        if (g.alt[i].kind != OUT_DELIVER) continue;
        if (g.alt[i].ordered_route) begin
          int cands[$];
          candidates(route_at(int'(g.msg.hdr.dst_id), g.msg.hdr_cycle), cands);
          foreach (cands[k]) if (cands[k] == port) hit = 1'b1;
          candidates(route_now(int'(g.msg.hdr.dst_id)), cands);
          foreach (cands[k]) if (cands[k] == port) hit = 1'b1;
        end else if (g.alt[i].ports[port]) begin
          hit = 1'b1;
        end
      end
      if (hit) add_stall(g, port);
    end
  endfunction

  // The link of the port went down, which ends its stall. Messages whose
  // tail arrives later reach the egress after the stall.
  function void disarm_stall(int port);
    stall_ports[port] = 1'b0;
    stall_cls[port] = '0;
  endfunction

  function int first_port(bit [MAX_PORTS-1:0] ports);
    for (int p = 0; p < MAX_PORTS; p++) if (ports[p]) return p;
    return -1;
  endfunction

  function void add_gen(csw_group g, csw_expect e);
    e.grp = g;
    g.alt.push_back(e);
    gen_q[first_port(e.ports)].push_back(e);
  endfunction

  // A message the switch may no longer deliver (reset or link down). One
  // cut on tx was routed to that egress; one cut on rx may or may not have
  // been routed.
  function void mark_lost(csw_group g, longint cycle, int tx_port = -1);
    if (g == null || g.done) return;
    g.done = 1'b1;
    g.lost = 1'b1;
    lost++;
    close_domain(g, cycle, 1'b1, tx_port, tx_port >= 0);
  endfunction

  // A message of a domain has ended: left on tx, discarded, or never routed
  function void close_domain(csw_group g, longint cycle, bit routed, int port, bit exact);
    csw_domain d;
    if (!g.ordered) return;
    d = domains[g.dom_key];
    foreach (d.live[i]) begin
      if (d.live[i] == g) begin
        d.live.delete(i);
        break;
      end
    end
    if (!routed) return;
    if (!exact) begin
      if (cycle > d.fuzzy_until) d.fuzzy_until = cycle;
      port = -1;
    end else if (cycle > d.drained_at) begin
      d.drained_at = cycle;
      d.drained_on_tx = !g.lost;
    end
    if (g.seq >= d.finished_seq) begin
      d.finished_seq = g.seq;
      d.pin_port = port;
    end
  endfunction

  // Discarded without a trace on tx: by a head timeout, or as unroutable
  // after waiting for a tracker entry
  function void vanish(csw_group g, longint cycle);
    if (g.stall_port >= 0) begin
      log_discard(g, cycle);
      g.done = 1'b1;
      close_domain(g, cycle, 1'b1, -1, 1'b0);
      return;
    end
    if (g.unrouted_drop) begin
      log_error(ERR_UNROUTABLE, g.msg.src_port, 1'b0, 1'b1, 1'b0, 1'b1, g.msg.hdr, cycle);
    end else begin
      timeouts++;
      log_error(ERR_HEAD_TIMEOUT, g.msg.src_port, 1'b0, 1'b0, 1'b0, 1'b1, g.msg.hdr, cycle);
    end
    g.done = 1'b1;
    close_domain(g, cycle, !g.unrouted_drop, -1, 1'b0);
  endfunction

  // Egresses an ordered message may leave on, from its domain's history:
  // the pinned egress while an earlier message of the domain was in flight
  // when it was routed, otherwise the first valid candidate of the table
  // when it was routed
  function bit [MAX_PORTS-1:0] ordered_ports(csw_group g, longint cycle, output string why);
    csw_domain          d = domains[g.dom_key];
    longint             h = g.msg.hdr_cycle;
    longint             f = d.drained_at;
    bit                 unsure = h <= d.fuzzy_until;
    bit                 pinned_ok;
    bit                 table_ok;
    bit [MAX_PORTS-1:0] ports = '0;
    int                 dst = int'(g.msg.hdr.dst_id);

    for (int i = d.live.size() - 1; i >= 0; i--) begin
      csw_group x = d.live[i];
      if (x == g || x.seq > g.seq) continue;
      if (x.may_vanish) begin
        vanish(x, cycle);
        unsure = 1'b1;
      end else begin
        foreach (x.alt[k]) if (x.alt[k].kind == OUT_GEN) unsure = 1'b1;
      end
    end
    f = d.drained_at;

    pinned_ok = unsure || h <= f + 1;
    table_ok = unsure || h >= f + 1 || g.may_wait;
    if (pinned_ok) begin
      if (d.pin_port >= 0) ports[d.pin_port] = 1'b1;
      else ports = '1;
    end
    if (table_ok) begin
      int     cands[$];
      longint from = h;
      if (g.may_wait || unsure) begin
        // Routed at any time up to now, after the domain drained
        if (!unsure && f > from) from = f;
        candidates(route_at(dst, from), cands);
        if (cands.size() != 0) ports[cands[0]] = 1'b1;
        for (int i = 0; i < rt_from[dst].size(); i++) begin
          if (rt_from[dst][i] > from && rt_from[dst][i] <= cycle) begin
            candidates(rt_val[dst][i], cands);
            if (cands.size() != 0) ports[cands[0]] = 1'b1;
          end
        end
      end else begin
        candidates(route_at(dst, h), cands);
        if (cands.size() != 0) ports[cands[0]] = 1'b1;
      end
    end
    why = $sformatf("domain %s header cycle %0d, last drained %0d on port %0d%s%s", g.dom_key, h,
                    f, d.pin_port, g.may_wait ? ", may have waited for an entry" : "",
                    unsure ? ", after a discard" : "");
    return ports;
  endfunction

  // A message partly sent on tx when the link went down
  function void tx_partial_lost(int port, flit_t first, longint cycle);
    int   tag = flit_tag(first);
    hdr_t h = first[HDR_W-1:0];
    if (tag != 0 && by_tag.exists(tag)) begin
      mark_lost(by_tag[tag], cycle, port);
      return;
    end
    for (int i = 0; i < gen_q[port].size(); i++) begin
      csw_expect e = gen_q[port][i];
      if (!e.grp.done && e.hdr == h) begin
        mark_lost(e.grp, cycle);
        return;
      end
    end
    csw_log::error($sformatf("port %0d tx: unknown message cut by link down: %s", port,
                             hdr_str(h)));
  endfunction

  function string flit_diff(flit_t seen, flit_t want);
    flit_t mask = cfg.flit_mask();
    for (int i = 0; i < cfg.flit_w; i += 32) begin
      if (seen[i+:32] != want[i+:32]) begin
        return $sformatf("bits %0d+: seen %08h expected %08h", i, seen[i+:32], want[i+:32]);
      end
    end
    return "";
  endfunction

  // A whole message seen on a tx port
  function void on_deliver(int port, side_t side, flit_t flit[$], longint cycle);
    hdr_t h = flit[0][HDR_W-1:0];
    int   tag = flit_tag(flit[0]);
    flit_t mask = cfg.flit_mask();

    last_delivery = cycle;

    if (tag != 0 && by_tag.exists(tag)) begin
      csw_group  g = by_tag[tag];
      csw_expect e = null;
      string     diff;
      foreach (g.alt[i]) if (g.alt[i].kind == OUT_DELIVER) e = g.alt[i];
      if (g.done) begin
        csw_log::error($sformatf("port %0d tx: message tag %0d delivered %s: %s", port, tag,
                                 g.lost ? "after it was lost" :
                                 (e == null ? "though it must be dropped" : "twice"),
                                 hdr_str(h)));
        return;
      end
      if (!g.armed) begin
        csw_log::error($sformatf("port %0d tx: message tag %0d delivered before its tail was sent: %s",
                                 port, tag, hdr_str(h)));
        return;
      end
      if (e == null) begin
        csw_log::error($sformatf("port %0d tx: message tag %0d delivered though it must be dropped or answered: %s",
                                 port, tag, hdr_str(h)));
        finish(g, cycle);
        close_domain(g, cycle, 1'b1, port, 1'b1);
        return;
      end
      if (e.ordered_route) begin
        string why;
        csw_domain d = domains[g.dom_key];
        bit [MAX_PORTS-1:0] ok = ordered_ports(g, cycle, why);
        if (!ok[port]) begin
          csw_log::error($sformatf("port %0d tx: ordered tag %0d from port %0d on a port that is not allowed (allowed %0h), %s: %s",
                                   port, tag, g.msg.src_port, ok, why, hdr_str(h)));
        end
        if (g.seq < d.delivered_seq) begin
          csw_log::error($sformatf("port %0d tx: ordered tag %0d of domain %s delivered after a later message of its domain",
                                   port, tag, g.dom_key));
        end
        foreach (d.live[i]) begin
          csw_group x = d.live[i];
          bit       other = 1'b0;
          foreach (x.alt[k]) if (x.alt[k].kind == OUT_GEN) other = 1'b1;
          if (x != g && x.seq < g.seq && !other) begin
            csw_log::error($sformatf("port %0d tx: ordered tag %0d of domain %s overtook tag %0d",
                                     port, tag, g.dom_key, x.msg.tag));
            break;
          end
        end
        if (g.seq > d.delivered_seq) d.delivered_seq = g.seq;
      end else if (!e.ports[port]) begin
        int    d = int'(g.msg.hdr.dst_id);
        int    last = rt_from[d].size() - 1;
        string hist = "";
        for (int i = (last > 2 ? last - 2 : 0); i <= last; i++) begin
          hist = {hist, $sformatf(" %06h from %0d", rt_val[d][i], rt_from[d][i])};
        end
        csw_log::error($sformatf("port %0d tx: message tag %0d from port %0d (header cycle %0d) on a port that is not a valid choice (allowed %0h), entry%s: %s",
                                 port, tag, g.msg.src_port, g.msg.hdr_cycle, e.ports, hist,
                                 hdr_str(h)));
      end
      if (h != e.hdr) begin
        csw_log::error($sformatf("port %0d tx: header of tag %0d\n  seen     %s\n  expected %s",
                                 port, tag, hdr_str(h), hdr_str(e.hdr)));
      end
      if (side.cls != e.cls) begin
        csw_log::error($sformatf("port %0d tx: tag %0d class %0d expected %0d", port, tag,
                                 side.cls, e.cls));
      end
      if (e.exp_vc >= 0 && int'(side.vc) != e.exp_vc) begin
        csw_log::error($sformatf("port %0d tx: ordered tag %0d on VC %0d, expected VC %0d", port,
                                 tag, side.vc, e.exp_vc));
      end
      if (flit.size() != e.flit.size()) begin
        csw_log::error($sformatf("port %0d tx: tag %0d has %0d flits, expected %0d", port, tag,
                                 flit.size(), e.flit.size()));
      end else begin
        flit_t seen_high = flit[0] & mask;
        flit_t want_high = e.flit[0] & mask;
        seen_high[HDR_W-1:0] = '0;
        want_high[HDR_W-1:0] = '0;
        diff = flit_diff(seen_high, want_high);
        if (diff != "") csw_log::error($sformatf("port %0d tx: tag %0d header flit upper bits %s",
                                                 port, tag, diff));
        for (int i = 1; i < flit.size(); i++) begin
          diff = flit_diff(flit[i] & mask, e.flit[i] & mask);
          if (diff != "") begin
            csw_log::error($sformatf("port %0d tx: tag %0d payload flit %0d %s", port, tag, i,
                                     diff));
            break;
          end
        end
      end
      delivered++;
      finish(g, cycle, port);
      close_domain(g, cycle, 1'b1, port, 1'b1);
      return;
    end

    // Messages made by the switch
    for (int i = 0; i < gen_q[port].size(); i++) begin
      csw_expect e = gen_q[port][i];
      hdr_t      seen = h;
      if (e.grp.done) continue;
      // Which agents "every agent" names is open: the build's agents or all
      // 32 mask bits. Both are taken here, see the failure list.
      if (e.hdr.opcode == OP_RSP_ERR && h.opcode == OP_RSP_ERR &&
          (h.agent_mask == '1 || h.agent_mask == cfg.all_agents())) begin
        seen.agent_mask = e.hdr.agent_mask;
      end
      if (e.hdr != seen) continue;
      if (side.cls != e.cls) begin
        csw_log::error($sformatf("port %0d tx: error response class %0d expected %0d: %s", port,
                                 side.cls, e.cls, hdr_str(h)));
      end
      if (flit.size() != e.flit.size()) begin
        csw_log::error($sformatf("port %0d tx: error response has %0d flits, expected %0d: %s",
                                 port, flit.size(), e.flit.size(), hdr_str(h)));
      end
      for (int f = 1; f < flit.size(); f++) begin
        if ((flit[f] & mask) != '0) begin
          csw_log::error($sformatf("port %0d tx: error response payload flit %0d not zero", port,
                                   f));
          break;
        end
      end
      if (cycle < e.earliest) begin
        csw_log::error($sformatf("port %0d tx: timeout response %0d cycles early: %s", port,
                                 e.earliest - cycle, hdr_str(h)));
      end
      if (e.err_type == ERR_HEAD_TIMEOUT) begin
        bit [MAX_PORTS-1:0] egress = '0;
        foreach (e.grp.alt[k]) if (e.grp.alt[k].kind == OUT_DELIVER) egress = e.grp.alt[k].ports;
        timeouts++;
        log_error(ERR_HEAD_TIMEOUT, e.grp.msg.src_port, 1'b0, 1'b0, 1'b0, 1'b1, e.grp.msg.hdr,
                  cycle, egress);
      end else if (e.err_type == CRD_STALL_ERR) begin
        log_discard(e.grp, cycle);
      end else if (e.late_log) begin
        log_error(ERR_UNROUTABLE, e.grp.msg.src_port, 1'b0, 1'b1, 1'b0, 1'b1, e.grp.msg.hdr,
                  cycle);
      end
      generated++;
      finish(e.grp, cycle, port);
      close_domain(e.grp, cycle, e.err_type inside {ERR_HEAD_TIMEOUT, CRD_STALL_ERR}, -1, 1'b0);
      gen_q[port].delete(i);
      return;
    end

    // Snoop copies and answers made by the filter
    if (cfg.filter_present && coh != null && coh.on_generated(port, side, flit, cycle)) begin
      generated++;
      return;
    end

    csw_log::error($sformatf("port %0d tx: unexpected message on class %0d VC %0d: %s", port,
                             side.cls, side.vc, hdr_str(h)));
  endfunction

  function void finish(csw_group g, longint cycle, int port = -1);
    g.done = 1'b1;
    g.deliver_cycle = cycle;
    g.deliver_port = port;
    left_queue(g);
  endfunction

  // A header on tx: the message has been routed, and has left any queue
  function void on_tx_header(flit_t first);
    int tag = flit_tag(first);
    if (tag == 0 || !by_tag.exists(tag)) return;
    by_tag[tag].tx_seen = 1'b1;
    left_queue(by_tag[tag]);
  endfunction

  function void left_queue(csw_group g);
    int port = g.msg.src_port;
    int cls = int'(g.msg.side_cls);
    if (g.ordered && g.msg.hdr_cycle > queue_passed[port][cls]) begin
      queue_passed[port][cls] = g.msg.hdr_cycle;
    end
  endfunction

  // Once the switch has drained, every message that may have been
  // discarded silently was discarded
  function void settle(longint cycle);
    foreach (by_tag[tag]) begin
      csw_group g = by_tag[tag];
      if (g.armed && !g.done && g.may_vanish) vanish(g, cycle);
    end
  endfunction

  // Messages still owed by the switch
  function int outstanding();
    int count = 0;
    foreach (by_tag[tag]) begin
      csw_group g = by_tag[tag];
      if (g.armed && !g.done && !g.may_vanish && !g.late_ok) count++;
    end
    return count;
  endfunction

  function void drain_check();
    int missing = 0;
    foreach (by_tag[tag]) begin
      csw_group g = by_tag[tag];
      if (g.done || (g.armed && g.late_ok)) continue;
      if (!g.armed) begin
        csw_log::error($sformatf("message tag %0d from port %0d never finished at its sender",
                                 tag, g.msg.src_port));
        continue;
      end
      if (g.may_vanish) begin
        vanish(g, 0);
        continue;
      end
      missing++;
      if (missing <= 10) begin
        string where = "";
        foreach (g.alt[i]) where = {where, $sformatf(" %s@%0h", g.alt[i].kind.name(),
                                                     g.alt[i].ports)};
        csw_log::error($sformatf("missing message tag %0d from port %0d (hdr cycle %0d):%s %s",
                                 tag, g.msg.src_port, g.msg.hdr_cycle, where,
                                 hdr_str(g.msg.hdr)));
      end
    end
    if (missing > 10) csw_log::error($sformatf("%0d messages missing in all", missing));
    if (cfg.filter_present && coh != null) coh.drain_check();
  endfunction

  // Capture: the error the switch logs first after the capture was emptied
  function void capture_candidates(ref err_event_t pick[$]);
    longint first = -1;
    bit     all_precise = 1'b1;
    pick.delete();
    // An imprecise event may carry a cycle after the real one, or none
    foreach (cap_events[i]) begin
      if (!cap_events[i].precise) all_precise = 1'b0;
      else if (first < 0 || cap_events[i].cycle < first) first = cap_events[i].cycle;
    end
    foreach (cap_events[i]) begin
      if (all_precise) begin
        if (cap_events[i].cycle == first) pick.push_back(cap_events[i]);
      end else if (cap_events[i].cycle <= first + CAP_SLACK || !cap_events[i].precise) begin
        pick.push_back(cap_events[i]);
      end
    end
    // Several in one cycle: the lowest rx port is captured
    if (all_precise && pick.size() > 1) begin
      err_event_t best = pick[0];
      foreach (pick[i]) begin
        if (!pick[i].tx && (best.tx || pick[i].port < best.port)) best = pick[i];
      end
      pick.delete();
      pick.push_back(best);
    end
  endfunction

  function void clear_capture();
    cap_events.delete();
  endfunction
endclass
