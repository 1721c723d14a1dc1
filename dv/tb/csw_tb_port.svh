// Die-to-die adapter model of one port: sender on rx, receiver on tx

typedef struct {
  int     gvc;
  pool_e  pool;
  longint leave;
} sink_entry_t;

typedef struct {
  crd_t   crd;
  longint ready;
  bit     overflow;
} crd_entry_t;

class csw_port;
  csw_env   env;
  csw_cfg   cfg;
  csw_model model;
  csw_rng   rng;
  int       id;
  // +trace_links prints each link change and each tx header
  bit       trace;

  // Link state
  bit     partner_ready;
  bit     sw_ready;
  bit     up;
  bit     up_q;
  // Up two and three cycles ago: the switch sees its link go down a cycle
  // late, and a flit it picked in that cycle is shown a cycle later still
  bit     up_qq;
  bit     up_qqq;
  // Flits still to come of the message open on each VC when the link fell
  int     cut_left[MAX_VCS];
  longint up_cycle;
  longint down_cycle;
  bit     first_credit_seen;
  int     partner_down_left;
  longint sw_ready_due;

  // Sender towards the switch rx
  csw_msg pend[MAX_VCS][$];
  csw_msg cur[MAX_VCS];
  longint next_ok[MAX_VCS];
  int     ded_held[MAX_VCS];
  int     prot_held;
  int     gen_held;
  int     stall_pct;
  int     burst_len;
  int     burst_left;
  bit     burst_on;
  int     gap_cycles;
  bit     hold;
  longint sent_flits;
  longint force_at;
  flit_t  force_data;
  side_t  force_side;

  // Receiver of the switch tx
  int          sw_ded[MAX_VCS];
  longint      sw_ded_at[MAX_VCS];
  int          sw_prot;
  int          sw_gen;
  // Returned last cycle, not yet spendable by the switch's registered choice
  int          fresh_ded[MAX_VCS];
  int          fresh_prot;
  int          fresh_gen;
  int          charged[MAX_VCS][3];
  sink_entry_t sink[$];
  crd_entry_t  crd_q[$];
  crd_entry_t  crd_now;
  bit          crd_now_valid;
  flit_t       asm_flit[MAX_VCS][$];
  side_t       asm_side[MAX_VCS];
  int          asm_need[MAX_VCS];
  bit          strict_spend;
  int          sink_lat_min;
  int          sink_lat_max;
  int          ret_lat_min;
  int          ret_lat_max;
  bit          sink_blocked;
  // Credits kept back from the switch: dedicated ones per class, and the
  // protected and general pools
  bit          crd_hold_cls[NUM_CLASSES];
  bit          crd_hold_shared;
  // Protected and general credits kept out of circulation, so that the
  // switch works with a smaller allotment
  int          crd_keep_prot;
  int          crd_keep_gen;
  // Fewest cycles between two credits returned to the switch (0: one a
  // cycle), for a partner that returns credit at a fixed slow rate
  int          crd_gap;
  longint      crd_gap_next;
  crd_entry_t  kept_crd[$];
  // Classes whose flits the device stops consuming, so their credits stay out
  bit          sink_hold[NUM_CLASSES];
  longint      rcvd_flits;
  longint      rcvd_cls_flits[NUM_CLASSES];
  // Cycles with no tx flit while the switch held protected credit for any
  // message
  longint      idle_with_prot;
  longint      last_tx_cycle;
  // Flits that spent the last usable credit of their pool in the first
  // cycle it could be spent, and headers that started on exactly the
  // credit their message and the open messages needed
  longint      edge_flits;
  longint      tight_starts;
  longint      sw_prot_at;
  longint      sw_gen_at;
  // Last cycle in which the credit-stall timer of each class restarted as
  // seen on the pins (a credit naming the class, a flit of it, link down),
  // and the longest wait between two such cycles
  longint      quiet_from[NUM_CLASSES];
  longint      quiet_max[NUM_CLASSES];
  // Cycles of tx headers, kept while a test asks for them
  bit          keep_hdr_cycles;
  longint      hdr_cycles[$];
  // Falls of link_ready_i this many ns after the rising edge, when not 0
  real         ready_fall_ns;

  // Values driven in the next cycle
  port_in_t drive;

  function new(csw_env e, int port);
    env = e;
    id = port;
    partner_ready = 1'b1;
    sink_lat_max = 12;
    ret_lat_max = 8;
    stall_pct = 0;
    strict_spend = 1'b0;
    force_at = -1;
    clear_link();
    drive.rx_valid = 1'b0;
    drive.rx_data = '0;
    drive.rx_side = '0;
    drive.tx_crd_valid = 1'b0;
    drive.tx_crd = '0;
    drive.link_ready = 1'b0;
  endfunction

  function void bind_env(csw_cfg c, csw_model m, csw_rng r);
    cfg = c;
    model = m;
    rng = r;
    trace = $test$plusargs("trace_links");
  endfunction

  // Both ends drop their credit state when the link goes down
  function void clear_link();
    for (int v = 0; v < MAX_VCS; v++) begin
      ded_held[v] = 0;
      sw_ded[v] = 0;
      for (int p = 0; p < 3; p++) charged[v][p] = 0;
      asm_flit[v].delete();
      asm_need[v] = 0;
    end
    prot_held = 0;
    gen_held = 0;
    sw_prot = 0;
    sw_gen = 0;
    foreach (fresh_ded[i]) fresh_ded[i] = 0;
    fresh_prot = 0;
    fresh_gen = 0;
    sink.delete();
    crd_q.delete();
    kept_crd.delete();
    crd_now_valid = 1'b0;
    first_credit_seen = 1'b0;
  endfunction

  // Queue a message for the switch rx
  function void send(csw_msg m);
    int v;
    m.src_port = id;
    if (m.vc < 0) begin
      if (m.hdr.ordered && m.ordered_class()) m.vc = int'(m.hdr.domain) % cfg.vcs_per_class;
      else m.vc = rng.below(cfg.vcs_per_class);
    end
    v = m.gvc(cfg);
    pend[v].push_back(m);
  endfunction

  function bit idle();
    for (int v = 0; v < cfg.num_vcs; v++) begin
      if (cur[v] != null || pend[v].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function int queued();
    int count = 0;
    for (int v = 0; v < cfg.num_vcs; v++) count += pend[v].size() + (cur[v] != null);
    return count;
  endfunction

  function bit holding();
    foreach (sink_hold[c]) if (sink_hold[c]) return 1'b1;
    return 1'b0;
  endfunction

  function bit sink_idle();
    return sink.size() == 0 && crd_q.size() == 0 && !crd_now_valid;
  endfunction

  function int sw_held(pool_e pool, int v);
    case (pool)
      POOL_DED:  return sw_ded[v];
      POOL_PROT: return sw_prot;
      POOL_GEN:  return sw_gen;
      default:   return 0;
    endcase
  endfunction

  // Credits of a pool that a flit of VC v may spend in this cycle: those
  // returned two cycles ago or earlier
  function int usable(pool_e pool, int v);
    case (pool)
      POOL_DED:  return sw_ded[v] - fresh_ded[v];
      POOL_PROT: return sw_prot - fresh_prot;
      POOL_GEN:  return sw_gen - fresh_gen;
      default:   return 0;
    endcase
  endfunction

  function longint pool_at(pool_e pool, int v);
    case (pool)
      POOL_DED:  return sw_ded_at[v];
      POOL_PROT: return sw_prot_at;
      default:   return sw_gen_at;
    endcase
  endfunction

  // A message starts only when the credits held cover its own flits and
  // the flits still to come of every message open on tx, so that no
  // started message waits for credit. A dedicated credit covers one flit of
  // its own VC, and request flits cannot take protected credit.
  function void check_open_cover(int v, hdr_t h);
    int need_req = 0;
    int need_other = 0;
    int owed = 0;
    int shared = usable(POOL_PROT, v) + usable(POOL_GEN, v);
    for (int u = 0; u < cfg.num_vcs; u++) begin
      int left;
      if (u == v) left = asm_need[v];
      else if (asm_flit[u].size() != 0) left = asm_need[u] - asm_flit[u].size();
      else continue;
      if (u != v) owed += left;
      if (usable(POOL_DED, u) > 0) left--;
      if (left <= 0) continue;
      if (u / cfg.vcs_per_class == CLS_REQ) need_req += left;
      else need_other += left;
    end
    if (need_req > usable(POOL_GEN, v) || need_req + need_other > shared) begin
      csw_log::error($sformatf("port %0d tx: message of %0d flits started while messages open on tx still owe %0d flits, with %0d protected and %0d general credits held beside the dedicated ones: %s",
                               id, asm_need[v], owed, usable(POOL_PROT, v), usable(POOL_GEN, v),
                               hdr_str(h)));
    end else if (need_req + need_other == shared && shared > 0) begin
      tight_starts++;
    end
  endfunction

  function void restart_quiet(int cls, longint cycle);
    if (cycle - quiet_from[cls] > quiet_max[cls]) quiet_max[cls] = cycle - quiet_from[cls];
    quiet_from[cls] = cycle;
  endfunction

  // Longest wait so far between two restarts of a class's timer
  function longint longest_quiet(int cls, longint cycle);
    if (cycle - quiet_from[cls] > quiet_max[cls]) return cycle - quiet_from[cls];
    return quiet_max[cls];
  endfunction

  function void clear_quiet(longint cycle);
    for (int c = 0; c < NUM_CLASSES; c++) begin
      quiet_from[c] = cycle;
      quiet_max[c] = 0;
    end
  endfunction

  // Receive one tx flit
  function void take_tx(port_out_t o, longint cycle);
    side_t side = o.tx_side;
    int    v;
    pool_e want;
    int    covered;
    hdr_t  h;

    model.tx_flits[id]++;
    if (!(up || up_q)) begin
      // Flits in the two cycles after the switch saw the link fall are
      // ignored, and a message they start is lost with the link.
      if (up_qq || up_qqq) begin
        v = cfg.gvc(side.cls, side.vc);
        if (trace) begin
          $display("TRACE cycle %0d port %0d tx flit after the link fell, tag %0d vc %0d.%0d left %0d",
                   cycle, id, flit_tag(o.tx_data), side.cls, side.vc, cut_left[v]);
        end
        if (cut_left[v] > 0) begin
          cut_left[v]--;
        end else begin
          h = o.tx_data[HDR_W-1:0];
          model.tx_partial_lost(id, o.tx_data, cycle);
          if (keep_hdr_cycles) hdr_cycles.push_back(cycle);
          cut_left[v] = int'(h.len);
        end
        return;
      end
      csw_log::error($sformatf("port %0d tx: flit while the link is down (since cycle %0d)", id,
                               down_cycle));
      return;
    end
    if (int'(side.vc) >= cfg.vcs_per_class) begin
      csw_log::error($sformatf("port %0d tx: VC %0d beyond the build", id, side.vc));
      return;
    end
    v = cfg.gvc(side.cls, side.vc);
    rcvd_flits++;
    rcvd_cls_flits[side.cls]++;
    last_tx_cycle = cycle;

    // Spending rule and credit, on the credits held two cycles before
    if (sw_ded[v] - fresh_ded[v] > 0) want = POOL_DED;
    else if (side.cls != CLS_REQ && sw_prot - fresh_prot > 0) want = POOL_PROT;
    else want = POOL_GEN;
    covered = sw_ded[v] - fresh_ded[v] + ((side.cls != CLS_REQ) ? sw_prot - fresh_prot : 0) +
        sw_gen - fresh_gen;
    if (asm_flit[v].size() == 0) begin
      h = o.tx_data[HDR_W-1:0];
      if (trace) begin
        $display("TRACE cycle %0d port %0d tx header tag %0d vc %0d.%0d: %s", cycle, id,
                 flit_tag(o.tx_data), side.cls, side.vc, hdr_str(h));
      end
      asm_need[v] = int'(h.len) + 1;
      if (int'(h.len) > MAX_PAYLOAD_FLITS) begin
        csw_log::error($sformatf("port %0d tx: header with len %0d: %s", id, h.len, hdr_str(h)));
        asm_need[v] = 1;
      end
      if (covered < asm_need[v]) begin
        csw_log::error($sformatf("port %0d tx: message of %0d flits started with credit for %0d: %s",
                                 id, asm_need[v], covered, hdr_str(h)));
      end else begin
        check_open_cover(v, h);
      end
      if (op_class(int'(h.opcode)) != int'(side.cls)) begin
        csw_log::error($sformatf("port %0d tx: header class %0d on sideband class %0d: %s", id,
                                 op_class(int'(h.opcode)), side.cls, hdr_str(h)));
      end
      asm_side[v] = side;
      model.on_tx_header(o.tx_data);
      if (keep_hdr_cycles) hdr_cycles.push_back(cycle);
    end
    if (strict_spend && side.pool != want) begin
      csw_log::error($sformatf("port %0d tx: flit on VC %0d.%0d names pool %0d, spending rule gives %0d (held ded %0d since cycle %0d, prot %0d, gen %0d)",
                               id, side.cls, side.vc, side.pool, want, sw_ded[v], sw_ded_at[v],
                               sw_prot, sw_gen));
    end
    if (usable(side.pool, v) == 1 && pool_at(side.pool, v) == cycle - 2) edge_flits++;
    restart_quiet(side.cls, cycle);
    if (sw_held(side.pool, v) <= 0) begin
      csw_log::error($sformatf("port %0d tx: flit on VC %0d.%0d without credit in pool %0d", id,
                               side.cls, side.vc, side.pool));
    end else begin
      case (side.pool)
        POOL_DED:  sw_ded[v]--;
        POOL_PROT: sw_prot--;
        default:   sw_gen--;
      endcase
    end
    if (side.pool <= POOL_GEN) begin
      charged[v][side.pool]++;
      sink.push_back('{gvc: v, pool: side.pool,
                       leave: cycle + (sink_lat_max > 0 ? rng.range(sink_lat_min, sink_lat_max) : 0)});
    end

    // Message assembly per VC
    asm_flit[v].push_back(o.tx_data);
    if (asm_flit[v].size() == asm_need[v]) begin
      if (!side.last) begin
        csw_log::error($sformatf("port %0d tx: last not set on flit %0d of a %0d-flit message",
                                 id, asm_need[v], asm_need[v]));
      end
      env.deliver(id, asm_side[v], asm_flit[v], cycle);
      asm_flit[v].delete();
    end else if (side.last) begin
      csw_log::error($sformatf("port %0d tx: last on flit %0d of a %0d-flit message", id,
                               asm_flit[v].size(), asm_need[v]));
      asm_flit[v].delete();
    end
  endfunction

  // Credit returned by the switch rx
  function void take_credit(crd_t crd);
    int v = cfg.gvc(crd.cls, crd.vc);
    if (!(up || up_q)) begin
      // Ignored in the cycle after the switch saw the link fall
      if (up_qq) return;
      csw_log::error($sformatf("port %0d rx: credit returned while the link is down (since cycle %0d)",
                               id, down_cycle));
      return;
    end
    if (!first_credit_seen) first_credit_seen = 1'b1;
    case (crd.pool)
      POOL_DED: begin
        if (int'(crd.vc) >= cfg.vcs_per_class) begin
          csw_log::error($sformatf("port %0d rx: dedicated credit for VC %0d beyond the build",
                                   id, crd.vc));
        end else begin
          ded_held[v]++;
          if (ded_held[v] > 1) begin
            csw_log::error($sformatf("port %0d rx: second dedicated credit for VC %0d.%0d", id,
                                     crd.cls, crd.vc));
            ded_held[v] = 1;
          end
        end
      end
      POOL_PROT: begin
        prot_held++;
        if (prot_held > cfg.prot_credits) begin
          csw_log::error($sformatf("port %0d rx: protected credits above the allotment", id));
          prot_held = cfg.prot_credits;
        end
      end
      POOL_GEN: begin
        gen_held++;
        if (gen_held > cfg.gen_credits) begin
          csw_log::error($sformatf("port %0d rx: general credits above the allotment", id));
          gen_held = cfg.gen_credits;
        end
      end
      default: csw_log::error($sformatf("port %0d rx: credit names pool 3", id));
    endcase
  endfunction

  // Sample the switch outputs of this cycle
  function void sample(port_out_t o, bit in_reset, bit entering, longint cycle);
    up_qqq = up_qq && !in_reset;
    up_qq = up_q && !in_reset;
    up_q = up;
    sw_ready = o.link_ready;
    up = sw_ready && partner_ready && !in_reset;

    // In the cycle in which the reset falls, the outputs still hold what the
    // switch launched at the edge before. The partner samples them at the
    // next edge, with the switch in reset, and takes none of them.
    if (entering) begin
      if (o.tx_valid === 1'b1 || o.rx_crd_valid === 1'b1 || o.link_ready === 1'b1) begin
        env.entering_active++;
      end
      o.tx_valid = 1'b0;
      o.rx_crd_valid = 1'b0;
    end else if (in_reset) begin
      if (o.tx_valid !== 1'b0 || o.rx_crd_valid !== 1'b0 || o.link_ready !== 1'b0) begin
        csw_log::error($sformatf("port %0d: output active in reset (tx %b crd %b ready %b)", id,
                                 o.tx_valid, o.rx_crd_valid, o.link_ready));
      end
    end else if ($isunknown({o.tx_valid, o.rx_crd_valid, o.link_ready})) begin
      csw_log::error($sformatf("port %0d: unknown control output after reset", id));
    end

    if (o.tx_valid === 1'b1) take_tx(o, cycle);
    else if (up && up_q && sw_prot - fresh_prot >= MAX_MSG_FLITS) idle_with_prot++;

    // Our credit presented this cycle can be spent from the cycle after next
    foreach (fresh_ded[i]) fresh_ded[i] = 0;
    fresh_prot = 0;
    fresh_gen  = 0;
    if (crd_now_valid) begin
      if (crd_now.overflow) begin
        restart_quiet(crd_now.crd.cls, cycle);
        model.log_error(ERR_CRD_OVERFLOW, id, 1'b1, 1'b1, 1'b1, 1'b0, '0, cycle);
      end else if (up || up_q) begin
        int v = cfg.gvc(crd_now.crd.cls, crd_now.crd.vc);
        restart_quiet(crd_now.crd.cls, cycle);
        case (crd_now.crd.pool)
          POOL_DED: begin
            sw_ded[v]++;
            sw_ded_at[v] = cycle;
            fresh_ded[v]++;
          end
          POOL_PROT: begin
            sw_prot++;
            sw_prot_at = cycle;
            fresh_prot++;
          end
          default: begin
            sw_gen++;
            sw_gen_at = cycle;
            fresh_gen++;
          end
        endcase
      end
      crd_now_valid = 1'b0;
    end

    if (o.rx_crd_valid === 1'b1) take_credit(o.rx_crd);

    // Link transitions
    if (trace && up != up_q) begin
      $display("TRACE cycle %0d port %0d link %s (switch %0d partner %0d)", cycle, id,
               up ? "up" : "down", sw_ready, partner_ready);
    end
    if (up && !up_q) begin
      up_cycle = cycle;
      grant_allotment(cycle);
    end
    if (up && !first_credit_seen && cycle > up_cycle + 3) begin
      csw_log::error($sformatf("port %0d rx: no credit within three cycles of link up (cycle %0d)",
                               id, up_cycle));
      first_credit_seen = 1'b1;
    end
    if (!up && up_q) link_down(cycle, in_reset);
    if (!up) for (int c = 0; c < NUM_CLASSES; c++) quiet_from[c] = cycle;

    // Flits leave our sink buffer in order, except that flits of held
    // classes stay behind, and their credits go back
    for (int i = 0; !sink_blocked && i < sink.size();) begin
      sink_entry_t s = sink[i];
      crd_entry_t  c;
      pool_e       pool;
      if (sink_hold[s.gvc / cfg.vcs_per_class]) begin
        i++;
        continue;
      end
      if (s.leave > cycle) break;
      sink.delete(i);
      if (charged[s.gvc][POOL_GEN] > 0) pool = POOL_GEN;
      else if (charged[s.gvc][POOL_PROT] > 0) pool = POOL_PROT;
      else pool = POOL_DED;
      charged[s.gvc][pool]--;
      c.crd.cls = cls_e'(s.gvc / cfg.vcs_per_class);
      c.crd.vc = s.gvc % cfg.vcs_per_class;
      c.crd.pool = pool;
      c.ready = cycle + 1 + (ret_lat_max > 0 ? rng.range(ret_lat_min, ret_lat_max) : 0);
      c.overflow = 1'b0;
      crd_q.push_back(c);
    end
  endfunction

  // Receiver grants its whole allotment once the link is up
  function void grant_allotment(longint cycle);
    longint start = cycle + rng.range(1, 3);
    for (int v = 0; v < cfg.num_vcs; v++) begin
      crd_entry_t c;
      c.crd.cls = cls_e'(v / cfg.vcs_per_class);
      c.crd.vc = v % cfg.vcs_per_class;
      c.crd.pool = POOL_DED;
      c.ready = start;
      c.overflow = 1'b0;
      crd_q.push_back(c);
    end
    for (int i = 0; i < cfg.prot_credits + cfg.gen_credits; i++) begin
      crd_entry_t c;
      c.crd.cls = CLS_DAT;
      c.crd.vc = 0;
      c.crd.pool = (i < cfg.prot_credits) ? POOL_PROT : POOL_GEN;
      c.ready = start;
      c.overflow = 1'b0;
      crd_q.push_back(c);
    end
  endfunction

  function void link_down(longint cycle, bit sw_reset);
    down_cycle = cycle;
    // Messages cut on tx are discarded by the switch
    for (int v = 0; v < cfg.num_vcs; v++) begin
      cut_left[v] = asm_flit[v].size() != 0 ? asm_need[v] - asm_flit[v].size() : 0;
      if (asm_flit[v].size() != 0 && !sw_reset) model.tx_partial_lost(id, asm_flit[v][0], cycle);
    end
    // Messages cut on rx are discarded too
    for (int v = 0; v < cfg.num_vcs; v++) begin
      if (cur[v] != null) begin
        // A switch reset clears the error log, so nothing is logged then
        if (cur[v].grp != null && sw_reset) model.mark_lost(cur[v].grp, cycle);
        else model.on_rx_cut(cur[v], cycle);
        cur[v] = null;
      end
    end
    clear_link();
  endfunction

  // Return one extra credit that takes a switch counter over its allotment
  function void inject_overflow(pool_e pool, int v);
    crd_entry_t c;
    c.crd.cls = cls_e'(v / cfg.vcs_per_class);
    c.crd.vc = v % cfg.vcs_per_class;
    c.crd.pool = pool;
    c.ready = 0;
    c.overflow = 1'b1;
    crd_q.push_front(c);
  endfunction

  function pool_e spend_pool(int v, cls_e cls, output bit ok);
    ok = 1'b1;
    if (ded_held[v] > 0) return POOL_DED;
    if (cls != CLS_REQ && prot_held > 0) return POOL_PROT;
    if (gen_held > 0) return POOL_GEN;
    ok = 1'b0;
    return POOL_GEN;
  endfunction

  function bit pool_empty(pool_e pool, int v, cls_e cls);
    case (pool)
      POOL_DED:  return ded_held[v] == 0;
      POOL_PROT: return cls == CLS_REQ || prot_held == 0;
      POOL_GEN:  return gen_held == 0;
      default:   return 1'b1;
    endcase
  endfunction

  function int kept(pool_e pool);
    int count = 0;
    foreach (kept_crd[i]) if (kept_crd[i].crd.pool == pool) count++;
    return count;
  endfunction

  // Decide the pins of the next cycle
  function void plan(longint cycle, bit in_reset);
    longint next = cycle + 1;
    int     choice[$];
    pool_e  pools[$];

    drive.rx_valid = 1'b0;
    drive.rx_side = '0;
    drive.tx_crd_valid = 1'b0;

    // Partner reset alone
    if (partner_down_left > 0) begin
      partner_down_left--;
      partner_ready = 1'b0;
    end else begin
      partner_ready = 1'b1;
    end
    drive.link_ready = partner_ready;

    // A flit presented without credit, while the link is down or before
    // the first credit came back
    if (force_at == next) begin
      drive.rx_valid = 1'b1;
      drive.rx_data = force_data;
      drive.rx_side = force_side;
      if (!in_reset) begin
        model.log_error(ERR_NO_CREDIT, id, 1'b0, 1'b1, 1'b1, 1'b1, force_data[HDR_W-1:0], next);
      end
      return;
    end

    if (!up || in_reset || !partner_ready) return;

    // Shared credits kept back, and those let go again
    for (int i = 0; i < crd_q.size();) begin
      pool_e pool = crd_q[i].crd.pool;
      if (crd_q[i].ready > next) break;
      if (!crd_q[i].overflow && ((pool == POOL_PROT && kept(POOL_PROT) < crd_keep_prot) ||
                                 (pool == POOL_GEN && kept(POOL_GEN) < crd_keep_gen))) begin
        kept_crd.push_back(crd_q[i]);
        crd_q.delete(i);
      end else begin
        i++;
      end
    end
    for (int i = kept_crd.size() - 1; i >= 0; i--) begin
      pool_e pool = kept_crd[i].crd.pool;
      if (kept(pool) > (pool == POOL_PROT ? crd_keep_prot : crd_keep_gen)) begin
        crd_entry_t c = kept_crd[i];
        kept_crd.delete(i);
        c.ready = next;
        crd_q.push_front(c);
      end
    end

    // Credit return, one per cycle
    foreach (crd_q[i]) begin
      if (crd_q[i].ready > next || next < crd_gap_next) break;
      if (crd_q[i].crd.pool == POOL_DED ? crd_hold_cls[crd_q[i].crd.cls] : crd_hold_shared) continue;
      crd_now = crd_q[i];
      crd_q.delete(i);
      crd_now_valid = 1'b1;
      drive.tx_crd_valid = 1'b1;
      drive.tx_crd = crd_now.crd;
      if (crd_gap > 0) crd_gap_next = next + crd_gap;
      break;
    end

    // Stalls come in bursts
    if (burst_left == 0) begin
      burst_left = (burst_len > 0) ? rng.range(1, burst_len) : 1;
      burst_on = !rng.chance(stall_pct);
    end
    burst_left--;
    if (!burst_on || hold) return;

    for (int v = 0; v < cfg.num_vcs; v++) begin
      csw_msg m = (cur[v] != null) ? cur[v] : (pend[v].size() != 0 ? pend[v][0] : null);
      bit     ok;
      pool_e  pool;
      if (m == null || next < next_ok[v] || (m.sent != 0 && m.hold_payload)) continue;
      if (m.sent == m.nocredit_at) begin
        if (!pool_empty(m.nocredit_pool, v, m.side_cls)) continue;
        pool = m.nocredit_pool;
      end else begin
        pool = spend_pool(v, m.side_cls, ok);
        if (!ok) continue;
      end
      choice.push_back(v);
      pools.push_back(pool);
    end
    if (choice.size() != 0) begin
      int pick = rng.below(choice.size());
      send_flit(choice[pick], pools[pick], next);
    end
  endfunction

  function void send_flit(int v, pool_e pool, longint t);
    csw_msg m;
    int     index;
    bit     credit;
    if (cur[v] == null) cur[v] = pend[v].pop_front();
    m = cur[v];
    index = m.sent;
    credit = (index != m.nocredit_at);

    drive.rx_valid = 1'b1;
    drive.rx_data = m.flit[index];
    drive.rx_side.cls = m.side_cls;
    drive.rx_side.vc = m.vc;
    drive.rx_side.last = (index == m.last_at);
    drive.rx_side.pool = pool;

    if (credit) begin
      case (pool)
        POOL_DED:  ded_held[v]--;
        POOL_PROT: prot_held--;
        default:   gen_held--;
      endcase
      model.rx_flits[id]++;
      sent_flits++;
    end
    if (index == 0) begin
      m.hdr_cycle = t;
      if (credit) model.on_header(m);
    end
    if (!credit && !m.refused) model.on_refused(m, index, t);
    m.sent++;
    next_ok[v] = t + 1 + m.gap;
    if (index == m.last_at) begin
      // The route is decided once the APB accesses of cycle t are known
      m.tail_cycle = t;
      env.tails.push_back(m);
      cur[v] = null;
    end
  endfunction

  // Credit state once everything is drained
  function void idle_check();
    if (!up) return;
    for (int v = 0; v < cfg.num_vcs; v++) begin
      if (ded_held[v] != 1) begin
        csw_log::error($sformatf("port %0d rx: dedicated credit of VC %0d.%0d not returned", id,
                                 v / cfg.vcs_per_class, v % cfg.vcs_per_class));
      end
      if (asm_flit[v].size() != 0) begin
        csw_log::error($sformatf("port %0d tx: message on VC %0d.%0d left unfinished", id,
                                 v / cfg.vcs_per_class, v % cfg.vcs_per_class));
      end
    end
    if (prot_held != cfg.prot_credits) begin
      csw_log::error($sformatf("port %0d rx: %0d of %0d protected credits returned", id,
                               prot_held, cfg.prot_credits));
    end
    if (gen_held != cfg.gen_credits) begin
      csw_log::error($sformatf("port %0d rx: %0d of %0d general credits returned", id, gen_held,
                               cfg.gen_credits));
    end
  endfunction
endclass
