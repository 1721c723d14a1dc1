// Blocking helpers of the tests: APB accesses, routes, drain and end checks
class csw_test_base;

  csw_env         env;
  csw_cfg         cfg;
  virtual csw_clk_if vif;
  string          test_name;
  longint         seed;
  logic [31:0]    route_plan[ROUTE_ENTRIES];
  bit             skip_port_counters;

  function new(csw_env e, virtual csw_clk_if clock, string name, longint test_seed);
    env = e;
    cfg = e.cfg;
    vif = clock;
    test_name = name;
    seed = test_seed;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(posedge vif.clk);
  endtask

  // A steady stream of messages from one port to a node, one every six
  // cycles, taking feed_ops in turn. Only data has payload, of
  // feed_data_len flits. The next goes once the last has started, because
  // the rx queue of the port may hold other traffic. Waits made with
  // wait_feeding keep it going.
  int     feed_ops[$];
  int     feed_from;
  int     feed_node;
  int     feed_data_len;
  int     feed_turn;
  longint feed_due;
  csw_msg feed_last;

  function void feed_start(int from, int node, int ops[$], int data_len = 1);
    feed_ops = ops;
    feed_from = from;
    feed_node = node;
    feed_data_len = data_len;
    feed_turn = 0;
    feed_due = env.cycle;
    feed_last = null;
  endfunction

  function void feed_step();
    csw_msg m;
    int     op;
    if (feed_ops.size() == 0 || env.cycle < feed_due) return;
    if (feed_last != null && feed_last.sent == 0) return;
    op = feed_ops[feed_turn % feed_ops.size()];
    m = env.make_msg(op, feed_node, (op_class(op) == CLS_DAT) ? feed_data_len : 0);
    m.hdr.poison = 1'b0;
    env.rebuild(m);
    env.port[feed_from].send(m);
    feed_last = m;
    feed_turn++;
    feed_due = env.cycle + 6;
  endfunction

  function void feed_stop();
    feed_ops.delete();
  endfunction

  task wait_feeding(int n);
    repeat (n) begin
      @(posedge vif.clk);
      feed_step();
    end
  endtask

  task apb_write(int addr, logic [31:0] data, bit expect_err = 1'b0);
    csw_apb_req r = env.apb.push(1'b1, addr, data);
    while (!r.done) @(posedge vif.clk);
    if (r.slverr != expect_err) begin
      csw_log::error($sformatf("apb write %04h: pslverr %0d, expected %0d", addr, r.slverr,
                               expect_err));
    end
  endtask

  // Setup cycle of the last read made by apb_read
  longint read_setup;

  task apb_read(int addr, output logic [31:0] data, input bit expect_err = 1'b0);
    csw_apb_req r = env.apb.push(1'b0, addr, '0);
    while (!r.done) @(posedge vif.clk);
    data = r.rdata;
    read_setup = r.start_cycle;
    if (r.slverr != expect_err) begin
      csw_log::error($sformatf("apb read %04h: pslverr %0d, expected %0d", addr, r.slverr,
                               expect_err));
    end
  endtask

  // A read with its setup phase in cycle setup and its access phase in the
  // next. The master must be idle and setup still ahead, or the read goes
  // out later and fails here.
  task apb_read_at(int addr, longint setup, output logic [31:0] data);
    csw_apb_req r = env.apb.push(1'b0, addr, '0);
    r.start_at = setup;
    while (!r.done) @(posedge vif.clk);
    data = r.rdata;
    if (r.slverr) csw_log::error($sformatf("apb read %04h: pslverr 1, expected 0", addr));
    if (r.start_cycle != setup || r.done_cycle != setup + 1) begin
      csw_log::error($sformatf("apb read %04h: setup in cycle %0d and access in %0d, expected setup in %0d and access in %0d",
                               addr, r.start_cycle, r.done_cycle, setup, setup + 1));
    end
  endtask

  task apb_expect(int addr, logic [31:0] want, logic [31:0] mask, string what);
    logic [31:0] value;
    apb_read(addr, value);
    if ((value & mask) !== (want & mask)) begin
      csw_log::error($sformatf("%s at %04h: read %08h, expected %08h (mask %08h)", what, addr,
                               value, want, mask));
    end
  endtask

  // Route entries
  function logic [31:0] route_value(int c0, int c1, int c2, int c3, int valid);
    return csw_route_pack(c0, c1, c2, c3, valid);
  endfunction

  function void plan_identity_routes();
    for (int d = 0; d < ROUTE_ENTRIES; d++) begin
      if (d == NODE_SWITCH) route_plan[d] = '0;
      else route_plan[d] = route_value(d % cfg.num_ports, 0, 0, 0, 4'b0001);
    end
  endfunction

  // Random entries: several candidates, some invalid or beyond the build
  function logic [31:0] random_route(int unroutable_pct);
    int cand[4];
    int valid = 0;
    int count = env.rng.range(1, 4);
    for (int k = 0; k < 4; k++) begin
      cand[k] = env.rng.chance(10) ? env.rng.range(cfg.num_ports, MAX_PORTS - 1) :
                                     env.rng.below(cfg.num_ports);
      if (k < count && env.rng.chance(85)) valid |= 1 << k;
    end
    if (env.rng.chance(unroutable_pct)) begin
      valid = 0;
    end else begin
      // Keep at least one usable candidate
      int k = env.rng.below(count);
      cand[k] = env.rng.below(cfg.num_ports);
      valid |= 1 << k;
    end
    return route_value(cand[0], cand[1], cand[2], cand[3], valid);
  endfunction

  function void plan_random_routes(int unroutable_pct);
    for (int d = 0; d < ROUTE_ENTRIES; d++) begin
      route_plan[d] = (d == NODE_SWITCH) ? '0 : random_route(unroutable_pct);
    end
  endfunction

  task program_routes();
    for (int d = 0; d < ROUTE_ENTRIES; d++) apb_write(env.reg_route[d], route_plan[d]);
  endtask

  task wait_links_up(int limit = 400);
    int waited = 0;
    bit all_up;
    do begin
      @(posedge vif.clk);
      waited++;
      all_up = 1'b1;
      for (int p = 0; p < cfg.num_ports; p++) begin
        if (!env.port[p].up || !env.port[p].first_credit_seen) all_up = 1'b0;
      end
    end while (!all_up && waited < limit);
    if (!all_up) csw_log::error($sformatf("links not up with credit after %0d cycles", limit));
  endtask

  // Reset released, links up, routes written
  task start_switch(bit identity = 1'b1);
    wait_links_up();
    if (identity) plan_identity_routes();
    program_routes();
  endtask

  task set_sinks(int sink_lat, int ret_lat);
    for (int p = 0; p < cfg.num_ports; p++) begin
      env.port[p].sink_lat_max = sink_lat;
      env.port[p].ret_lat_max = ret_lat;
    end
  endtask

  task set_stalls(int pct, int burst);
    for (int p = 0; p < cfg.num_ports; p++) begin
      env.port[p].stall_pct = pct;
      env.port[p].burst_len = burst;
    end
  endtask

  task drain(int limit = 20000);
    int waited = 0;
    int calm = 0;
    while (calm < 40 && waited < limit && !env.hung) begin
      @(posedge vif.clk);
      waited++;
      if (env.quiet()) calm++;
      else calm = 0;
    end
    if (calm < 40 && !env.hung) begin
      csw_log::error($sformatf("drain: not quiet after %0d cycles, %0d messages owed", limit,
                               env.model.outstanding()));
    end
  endtask

  // Error status, counters, capture and interrupt against the model
  task check_errors();
    logic [31:0] value;
    logic [31:0] info;
    logic [31:0] words[4];
    err_event_t  pick[$];
    bit          found;

    apb_read(env.reg_err_status, value);
    if (value[NUM_ERR_TYPES-1:0] !== env.model.err_status) begin
      csw_log::error($sformatf("ERR_STATUS %03h, expected %03h", value[NUM_ERR_TYPES-1:0],
                               env.model.err_status));
    end
    for (int t = 0; t < NUM_ERR_TYPES; t++) begin
      apb_read(env.reg_err_count[t], value);
      if (value[15:0] !== 16'(env.model.err_count[t])) begin
        csw_log::error($sformatf("ERR_COUNT[%0d] %0d, expected %0d", t, value[15:0],
                                 env.model.err_count[t]));
      end
    end

    apb_read(env.reg_err_cap_info, info);
    for (int w = 0; w < 4; w++) apb_read(env.reg_err_cap_hdr[w], words[w]);
    env.model.capture_candidates(pick);
    if (pick.size() == 0) begin
      if (csw_cap_info_valid(info)) begin
        csw_log::error($sformatf("ERR_CAP_INFO %08h valid with no error logged", info));
      end
    end else if (!csw_cap_info_valid(info)) begin
      csw_log::error($sformatf("ERR_CAP_INFO %08h not valid after an error of type %0d", info,
                               pick[0].etype));
    end else begin
      hdr_t seen = {words[3], words[2], words[1], words[0]};
      found = 1'b0;
      foreach (pick[i]) begin
        bit where_ok;
        if (csw_cap_info_type(info) != pick[i].etype) continue;
        if (pick[i].side_known) begin
          where_ok = csw_cap_info_port(info) == pick[i].port &&
                     csw_cap_info_tx(info) == pick[i].tx;
        end else begin
          where_ok = (csw_cap_info_tx(info) == 0 && csw_cap_info_port(info) == pick[i].port) ||
                     (csw_cap_info_tx(info) == 1 && pick[i].alt_ports[csw_cap_info_port(info)]);
        end
        if (!where_ok) continue;
        if (pick[i].hdr_known && seen != pick[i].hdr) continue;
        if (pick[i].cls >= 0 && csw_cap_info_class(info) != pick[i].cls) continue;
        found = 1'b1;
      end
      if (!found) begin
        csw_log::error($sformatf("capture type %0d port %0d tx %0d class %0d %s matches no first error (expected type %0d port %0d tx %0d class %0d %s)",
                                 csw_cap_info_type(info), csw_cap_info_port(info),
                                 csw_cap_info_tx(info), csw_cap_info_class(info), hdr_str(seen),
                                 pick[0].etype, pick[0].port, pick[0].tx, pick[0].cls,
                                 hdr_str(pick[0].hdr)));
        foreach (pick[i]) begin
          $display("  candidate type %0d port %0d tx %0d class %0d cycle %0d precise %0d",
                   pick[i].etype, pick[i].port, pick[i].tx, pick[i].cls, pick[i].cycle,
                   pick[i].precise);
        end
        foreach (env.model.cap_events[i]) begin
          if (env.model.cap_events[i].hdr == seen) begin
            $display("  the captured header was logged by the model in cycle %0d, precise %0d",
                     env.model.cap_events[i].cycle, env.model.cap_events[i].precise);
          end
        end
      end
    end

    apb_read(env.reg_err_irq_en, value);
    if (value[NUM_ERR_TYPES-1:0] !== env.model.irq_en) begin
      csw_log::error($sformatf("ERR_IRQ_EN %03h, expected %03h", value[NUM_ERR_TYPES-1:0],
                               env.model.irq_en));
    end
    wait_cycles(2);
    if (env.irq !== |(env.model.err_status & env.model.irq_en)) begin
      csw_log::error($sformatf("env.irq %b with status %03h and enable %03h", env.irq,
                               env.model.err_status, env.model.irq_en));
    end
  endtask

  // The capture holds the stall of a port: type 9 on its tx, the class
  // whose timer fired and a zero header. With seen_setup, the setup cycle of
  // a read that found the port's CRD_STALLED bit set, the capture read has
  // its setup STALL_SHOW_CYCLES later, because the bit may have set and the
  // event been logged in that very cycle. A credit overflow or a discard of
  // another class that delays the event would itself be captured first and
  // fail the check, so we wait no longer for it.
  task expect_stall_capture(int port, int cls, string what, longint seen_setup = -1);
    logic [31:0] info;
    logic [31:0] words[4];
    longint      setup = seen_setup + STALL_SHOW_CYCLES;
    if (seen_setup >= 0 && setup > env.cycle) apb_read_at(env.reg_err_cap_info, setup, info);
    else apb_read(env.reg_err_cap_info, info);
    for (int w = 0; w < 4; w++) apb_read(env.reg_err_cap_hdr[w], words[w]);
    if (!csw_cap_info_valid(info) || csw_cap_info_type(info) != CRD_STALL_ERR ||
        csw_cap_info_port(info) != port || csw_cap_info_tx(info) != 1 ||
        csw_cap_info_class(info) != cls || {words[3], words[2], words[1], words[0]} != '0) begin
      csw_log::error($sformatf("%s: capture valid %0d type %0d port %0d tx %0d class %0d, header %08h_%08h_%08h_%08h; expected the stall of port %0d on tx, class %0d, zero header",
                               what, csw_cap_info_valid(info), csw_cap_info_type(info),
                               csw_cap_info_port(info), csw_cap_info_tx(info),
                               csw_cap_info_class(info), words[3], words[2], words[1], words[0],
                               port, cls));
    end
  endtask

  task clear_errors();
    apb_write(env.reg_err_status, 32'h1FF);
    apb_write(env.reg_err_cap_info, 32'h8000_0000);
    for (int t = 0; t < NUM_ERR_TYPES; t++) apb_write(env.reg_err_count[t], 32'h0);
  endtask

  task check_port_counters();
    logic [31:0] value;
    for (int p = 0; p < cfg.num_ports; p++) begin
      apb_read(env.reg_port_rx[p], value);
      if (value !== 32'(env.model.rx_flits[p])) begin
        csw_log::error($sformatf("PORT_RX_FLITS[%0d] %0d, expected %0d", p, value,
                                 env.model.rx_flits[p]));
      end
      apb_read(env.reg_port_tx[p], value);
      if (value !== 32'(env.model.tx_flits[p])) begin
        csw_log::error($sformatf("PORT_TX_FLITS[%0d] %0d, expected %0d", p, value,
                                 env.model.tx_flits[p]));
      end
    end
  endtask

  // Every test ends here: drain, then nothing owed and every credit home
  task end_checks();
    env.gen_on = 1'b0;
    foreach (env.dev[i]) env.dev[i].active = 1'b0;
    drain();
    env.model.drain_check();
    for (int p = 0; p < cfg.num_ports; p++) begin
      env.port[p].idle_check();
      if (env.port[p].sink_blocked || env.port[p].holding()) begin
        csw_log::error($sformatf("port %0d sink left blocked by the test", p));
      end
    end
    check_errors();
    if (!skip_port_counters) check_port_counters();
  endtask

  task finish_test();
    int errors = csw_log::errors;
    $display("TEST %s build %s seed %0d: %0d cycles, %0d delivered, %0d generated, %0d lost",
             test_name, cfg.name, seed, env.cycle, env.model.delivered, env.model.generated,
             env.model.lost);
    if (errors == 0) begin
      $display("TEST_RESULT PASS %s %s", test_name, cfg.name);
      $finish;
    end else begin
      $display("TEST_RESULT FAIL %s %s errors=%0d", test_name, cfg.name, errors);
      $fatal(1, "test %s failed with %0d errors", test_name, errors);
    end
  endtask
endclass
