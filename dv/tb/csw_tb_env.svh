// Testbench environment: ports, APB, devices, reset and the cycle step

class csw_env;
  csw_cfg    cfg;
  csw_rng    rng;
  csw_model  model;
  csw_coh    coh;
  csw_port   port[MAX_PORTS];
  csw_apb    apb;
  csw_device dev[$];
  csw_device port_dev[MAX_PORTS];

  longint cycle;
  csw_msg tails[$];

  // Reset as driven and as the block sees it
  bit     rst_n;
  bit     rst_n_cur;
  int     rst_low_left;
  longint rise_cycle;
  bit     in_reset;
  bit     rst_n_was;
  // First cycle of a reset, whose outputs were launched before it fell
  bit     reset_entering;
  int     entering_active;
  // Falls of rst_ni this many ns after the rising edge, when not 0
  real    rst_fall_ns;
  bit     sw_ready_seen[MAX_PORTS];

  // Port-facing outputs watched for a change away from a rising edge
  bit     pin_watch;
  int     pin_faults;
  bit [MAX_PORTS-1:0] pin_moved_ports[string];

  // Pins of the current cycle
  port_out_t pin_out[MAX_PORTS];
  apb_out_t  apb_out;
  logic      irq;

  // Watchdog
  longint max_cycles;
  int     hang_limit;
  longint last_progress;
  bit     hung;

  // Traffic generator of the random tests
  bit     gen_on;
  int     gen_rate;
  int     gen_max_queue;
  int     gen_dst_ids[$];
  int     gen_ordered_pct;
  int     gen_domains;
  int     gen_poison_pct;
  int     gen_cls_weight[NUM_CLASSES];
  bit     gen_uniform_ports;

  // Register offsets from the C header
  int reg_id;
  int reg_build0;
  int reg_build1;
  int reg_class_weight;
  int reg_age_limit;
  int reg_head_timeout;
  int reg_trk_timeout;
  int reg_crd_timeout;
  int reg_crd_stalled;
  int reg_err_status;
  int reg_err_irq_en;
  int reg_err_cap_info;
  int reg_err_cap_hdr[4];
  int reg_err_count[NUM_ERR_TYPES];
  int reg_route[ROUTE_ENTRIES];
  int reg_port_rx[MAX_PORTS];
  int reg_port_tx[MAX_PORTS];
  int reg_agent[MAX_AGENTS];
  int reg_sf_ctrl;
  int reg_sf_status;

  function new(csw_cfg c, longint unsigned seed);
    cfg = c;
    rng = new(seed);
    model = new(cfg);
    apb = new(this);
    for (int p = 0; p < MAX_PORTS; p++) begin
      port[p] = new(this, p);
      port[p].bind_env(cfg, model, rng);
    end
    rst_n = 1'b0;
    rst_n_cur = 1'b0;
    // rst_ni falls before the first edge, so cycle 0 is the first in reset
    rst_n_was = 1'b1;
    rst_low_left = 4;
    rise_cycle = -100;
    in_reset = 1'b1;
    max_cycles = 200000;
    hang_limit = 5000;
    gen_rate = 30;
    gen_max_queue = 8;
    gen_domains = 4;
    foreach (gen_cls_weight[i]) gen_cls_weight[i] = 1;
    read_offsets();
    coh = new(this);
    model.coh = coh;
  endfunction

  function void read_offsets();
    reg_id = csw_reg_id();
    reg_build0 = csw_reg_build0();
    reg_build1 = csw_reg_build1();
    reg_class_weight = csw_reg_class_weight();
    reg_age_limit = csw_reg_age_limit();
    reg_head_timeout = csw_reg_head_timeout();
    reg_trk_timeout = csw_reg_trk_timeout();
    reg_crd_timeout = csw_reg_crd_timeout();
    reg_crd_stalled = csw_reg_crd_stalled();
    reg_err_status = csw_reg_err_status();
    reg_err_irq_en = csw_reg_err_irq_en();
    reg_err_cap_info = csw_reg_err_cap_info();
    for (int i = 0; i < 4; i++) reg_err_cap_hdr[i] = csw_reg_err_cap_hdr(i);
    for (int t = 0; t < NUM_ERR_TYPES; t++) reg_err_count[t] = csw_reg_err_count(t);
    for (int d = 0; d < ROUTE_ENTRIES; d++) reg_route[d] = csw_reg_route(d);
    for (int p = 0; p < MAX_PORTS; p++) begin
      reg_port_rx[p] = csw_reg_port_rx_flits(p);
      reg_port_tx[p] = csw_reg_port_tx_flits(p);
    end
    for (int a = 0; a < MAX_AGENTS; a++) reg_agent[a] = csw_reg_agent(a);
    reg_sf_ctrl = csw_reg_sf_ctrl();
    reg_sf_status = csw_reg_sf_status();
  endfunction

  function void add_device(csw_device d);
    dev.push_back(d);
    foreach (d.ports[i]) port_dev[d.ports[i]] = d;
  endfunction

  // Reset of the whole block, low from the next planned cycle; returns the
  // first cycle with rst_ni high again
  function longint start_reset(int cycles);
    rst_low_left = cycles;
    return cycle + cycles + 1;
  endfunction

  // Side effects of a finished APB access on the model
  function void apb_done(csw_apb_req r, longint at);
    int a = int'(r.addr);
    if (!r.write || r.slverr) return;
    if (cfg.filter_present) coh.on_apb_write(a, r.wdata, at);
    if (a >= reg_route[0] && a <= reg_route[ROUTE_ENTRIES-1] && ((a - reg_route[0]) % 4) == 0) begin
      // A table write routes headers received from the cycle after its
      // access phase on
      model.route_write((a - reg_route[0]) / 4, r.wdata & 32'h00FF_FFFF, at + 1);
    end else if (a == reg_err_status) begin
      model.err_status &= ~r.wdata[NUM_ERR_TYPES-1:0];
    end else if (a == reg_err_irq_en) begin
      model.irq_en = r.wdata[NUM_ERR_TYPES-1:0];
    end else if (a == reg_err_cap_info) begin
      if (r.wdata[31]) model.clear_capture();
    end else if (a == reg_head_timeout) begin
      model.head_timeout_write(int'(r.wdata[15:0]), at);
    end else begin
      for (int t = 0; t < NUM_ERR_TYPES; t++) if (a == reg_err_count[t]) model.err_count[t] = 0;
      for (int p = 0; p < cfg.num_ports; p++) begin
        if (a == reg_port_rx[p]) model.rx_flits[p] = 0;
        if (a == reg_port_tx[p]) model.tx_flits[p] = 0;
      end
    end
  endfunction

  function void deliver(int p, side_t side, flit_t flit[$], longint at);
    last_progress = at;
    model.on_deliver(p, side, flit, at);
    if (port_dev[p] != null) port_dev[p].receive(p, side, flit);
  endfunction

  // Message with random fields, valid by the class rules
  function csw_msg make_msg(int op, int dst_id, int len = -1);
    csw_msg m = new();
    hdr_t   h;
    int     cls = op_class(op);
    h.opcode = opcode_e'(op);
    h.dst_id = dst_id[NODE_W-1:0];
    h.src_id = rng.below(62);
    h.txn_id = rng.next();
    h.addr = {rng.next(), rng.next()};
    if (len >= 0) h.len = len;
    else if (cls == CLS_DAT) h.len = rng.range(1, MAX_PAYLOAD_FLITS);
    else h.len = 0;
    h.ordered = 1'b0;
    h.domain = rng.next();
    h.poison = (cls != CLS_DAT) && rng.chance(10);
    h.status = status_e'(rng.below(4));
    h.orig_id = rng.next();
    h.agent_mask = rng.next();
    h.granted = grant_e'(rng.below(4));
    h.mcast = cfg.filter_present ? 1'b0 : rng.chance(20);
    h.rsvd = rng.next();
    m.hdr = h;
    m.side_cls = cls_e'(cls);
    m.build(cfg, rng);
    return m;
  endfunction

  // Rebuild the flits after a test changed header fields
  function void rebuild(csw_msg m);
    m.build(cfg, rng);
  endfunction

  function int random_op(int cls);
    case (cls)
      CLS_REQ: return rng.range(0, 3);
      CLS_SNP: return rng.range(8, 11);
      CLS_RSP: return rng.range(16, 22);
      default: return rng.range(24, 29);
    endcase
  endfunction

  function int random_class();
    int total = 0;
    int pick;
    foreach (gen_cls_weight[i]) total += gen_cls_weight[i];
    pick = rng.below(total);
    foreach (gen_cls_weight[i]) begin
      if (pick < gen_cls_weight[i]) return i;
      pick -= gen_cls_weight[i];
    end
    return 0;
  endfunction

  // One random message from a port, as the random tests send them
  function csw_msg random_msg(int src);
    int     cls = random_class();
    int     op = random_op(cls);
    int     dst = gen_dst_ids[rng.below(gen_dst_ids.size())];
    csw_msg m;
    // SNP to the broadcast ID is legal, others to 62 and 63 are malformed
    if (dst == NODE_BCAST && cls != CLS_SNP) dst = rng.below(62);
    if (dst == NODE_BCAST && op == OP_BI_SNP) op = OP_SNP_INV;
    m = make_msg(op, dst);
    // A home snoop to the filter carries zero in the fields that its copies
    // clear
    if (dst == NODE_BCAST && cfg.filter_present) begin
      m.hdr.domain = '0;
      m.hdr.poison = 1'b0;
      m.hdr.status = ST_OK;
      m.hdr.granted = GR_I;
      m.hdr.rsvd = '0;
    end
    if (cls == CLS_REQ || cls == CLS_DAT) begin
      if (rng.chance(gen_ordered_pct)) begin
        m.hdr.ordered = 1'b1;
        m.hdr.domain = rng.below(gen_domains);
      end
    end
    if (cls == CLS_DAT) m.hdr.poison = rng.chance(gen_poison_pct);
    // Poison on unroutable data has no rule for which error is logged
    if (cls == CLS_DAT && m.hdr.poison &&
        model.candidate_count(int'(m.hdr.dst_id)) == 0) begin
      m.hdr.poison = 1'b0;
    end
    rebuild(m);
    return m;
  endfunction

  function void generate_traffic();
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (port[p].queued() >= gen_max_queue) continue;
      if (!rng.chance(gen_rate)) continue;
      port[p].send(random_msg(p));
    end
  endfunction

  // Everything sent, delivered and credited back
  function bit quiet();
    for (int p = 0; p < cfg.num_ports; p++) begin
      if (!port[p].idle() || !port[p].sink_idle()) return 1'b0;
    end
    if (cfg.filter_present && !coh.quiet()) return 1'b0;
    return model.outstanding() == 0 && apb.q.size() == 0 && apb.cur == null;
  endfunction

  // One cycle: sample what the switch presents, then plan the next inputs
  function void step();
    csw_log::cycle = cycle;
    in_reset = !rst_n_cur || (cycle < rise_cycle + 2);
    reset_entering = !rst_n_cur && rst_n_was;

    for (int p = 0; p < cfg.num_ports; p++) begin
      bit was = sw_ready_seen[p];
      port[p].sample(pin_out[p], in_reset, reset_entering, cycle);
      if (pin_out[p].tx_valid === 1'b1) last_progress = cycle;
      if (!in_reset && rst_n_cur) begin
        if (pin_out[p].link_ready === 1'b1) sw_ready_seen[p] = 1'b1;
        else if (was) csw_log::error($sformatf("port %0d: link_ready_o fell outside reset", p));
        if (cycle == rise_cycle + 4 && pin_out[p].link_ready !== 1'b1) begin
          csw_log::error($sformatf("port %0d: link_ready_o not high four cycles after reset", p));
        end
      end else begin
        sw_ready_seen[p] = 1'b0;
      end
    end
    apb.sample(apb_out, in_reset && !reset_entering, cycle);

    // Tails sent in this cycle, now that its route-table writes are known
    while (tails.size() != 0 && tails[0].tail_cycle <= cycle) begin
      csw_msg m = tails.pop_front();
      model.on_tail(m, m.tail_cycle);
    end
    if (!in_reset && $isunknown(irq)) csw_log::error("irq_o unknown after reset");

    foreach (dev[i]) dev[i].tick(cycle);
    if (gen_on) generate_traffic();

    // Reset for the next cycle
    if (rst_low_left > 0) begin
      if (rst_n_cur) begin
        model.reset(cycle + 1);
        apb.abandon();
        foreach (dev[i]) dev[i].on_reset();
        coh.on_reset();
        coh.after_agent_reset(cycle + 1);
      end
      rst_n = 1'b0;
      rst_low_left--;
    end else begin
      if (!rst_n_cur) rise_cycle = cycle + 1;
      rst_n = 1'b1;
    end

    for (int p = 0; p < cfg.num_ports; p++) begin
      port[p].plan(cycle, !rst_n || (cycle + 1 < rise_cycle + 2));
    end
    apb.plan(cycle);

    // Watchdog
    if (cycle >= max_cycles && !hung) begin
      csw_log::error($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      hung = 1'b1;
    end
    if (cycle - last_progress > hang_limit && !hung && (cycle % 256) == 0) begin
      if (model.outstanding() != 0) begin
        csw_log::error($sformatf("watchdog: %0d messages owed and no tx flit for %0d cycles",
                                 model.outstanding(), hang_limit));
        hung = 1'b1;
      end else begin
        last_progress = cycle;
      end
    end

    rst_n_was = rst_n_cur;
    rst_n_cur = rst_n;
    cycle++;
  endfunction
endclass
