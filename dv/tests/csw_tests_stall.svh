// Credit stalls of several ports at once and the cycle of CRD_STALLED,
// included in the csw_tests class

  // Ticks of CRD_TIMEOUT that fire the starved timers, and the ticks a class
  // is left starved with the timeout off before that write
  localparam int MANY_FIRE_TICKS = 4;
  localparam int MANY_STARVE_TICKS = 7;
  // Messages each stalled port has to discard once its credit is spent
  localparam int MANY_QUEUE = 24;
  // Cycles between two reads of ERR_COUNT[9] while the ports discard
  localparam int MANY_POLL = 64;
  // Latency jitter allowed between a discard and its error response on tx
  localparam int MANY_JITTER = 4;
  // The measured window ends once a stalled port has fewer left than this
  localparam int MANY_LOW = 4;

  // Lanes: a stalled port, the class it stalls in, and the one source of
  // the messages of that class it discards. A port may have several lanes.
  int          many_port[$];
  int          many_source[$];
  int          many_cls[$];
  csw_msg      many_msgs[MAX_PORTS][$];
  // Lanes left out of the windows until their class is sent
  bit          many_off[MAX_PORTS];
  // Cycles in which a response-class flit left on each lane's source
  longint      many_answer[MAX_PORTS][$];
  longint      many_answer_seen[MAX_PORTS];
  // ERR_COUNT[9] read in the background, with the cycle of each access
  csw_apb_req  many_count_req;
  longint      many_count_at[$];
  int          many_count_val[$];

  function void many_lane(int port, int source, int cls);
    int lane = many_port.size();
    many_port.push_back(port);
    many_source.push_back(source);
    many_cls.push_back(cls);
    many_msgs[lane].delete();
    many_answer[lane].delete();
    many_off[lane] = 1'b0;
  endfunction

  // Lanes whose responses show the discards of their port
  function bit many_answered_lane(int lane);
    return many_cls[lane] != CLS_DAT && !many_off[lane];
  endfunction

  // Port k * i + 1 stalls and port k * i sends it everything it discards,
  // with the pairs spread over the ports
  function void many_pairs(int count, int cls);
    int stride = cfg.num_ports / count;
    if (stride > 4) stride = 4;
    many_port.delete();
    many_source.delete();
    many_cls.delete();
    for (int i = 0; i < count; i++) many_lane(stride * i + 1, stride * i, cls);
  endfunction

  function logic [31:0] many_mask();
    logic [31:0] mask = '0;
    foreach (many_port[i]) mask[many_port[i]] = 1'b1;
    return mask;
  endfunction

  // Queues the messages of a lane at its source
  function void many_send(int lane, int ops[$], int count, int len = 0);
    for (int k = 0; k < count; k++) begin
      csw_msg m = plain_msg(ops[k % ops.size()], many_port[lane], len);
      env.port[many_source[lane]].send(m);
      many_msgs[lane].push_back(m);
    end
  endfunction

  // Messages of a lane not yet delivered or answered, in the switch or
  // still at its source. A discarded data message leaves no trace, so a
  // data lane never counts down.
  function int many_left(int lane);
    int count = 0;
    for (int k = 0; k < many_msgs[lane].size(); k++) begin
      if (many_msgs[lane][k].grp == null || !many_msgs[lane][k].grp.done) count++;
    end
    return count;
  endfunction

  function int many_left_total();
    int count = 0;
    foreach (many_port[i]) if (many_answered_lane(i)) count += many_left(i);
    return count;
  endfunction

  // Fewest messages left at a port with answered lanes
  function int many_left_least();
    int least = -1;
    foreach (many_port[i]) begin
      int left = 0;
      if (!many_answered_lane(i)) continue;
      foreach (many_port[j]) if (many_port[j] == many_port[i] && many_answered_lane(j)) left += many_left(j);
      if (least < 0 || left < least) least = left;
    end
    return least;
  endfunction

  // Each source's tx carries nothing but the error responses of its lane
  function void many_record_start();
    foreach (many_port[i]) begin
      many_answer[i].delete();
      many_answer_seen[i] = env.port[many_source[i]].rcvd_cls_flits[CLS_RSP];
    end
  endfunction

  function void many_record();
    foreach (many_port[i]) begin
      longint seen = env.port[many_source[i]].rcvd_cls_flits[CLS_RSP];
      if (seen != many_answer_seen[i]) begin
        many_answer[i].push_back(env.cycle);
        many_answer_seen[i] = seen;
      end
    end
  endfunction

  function int many_answers_in(int lane, longint from, longint to);
    int count = 0;
    foreach (many_answer[lane][k]) if (many_answer[lane][k] >= from && many_answer[lane][k] <= to) count++;
    return count;
  endfunction

  function void many_poll();
    if (many_count_req != null && many_count_req.done) begin
      many_count_at.push_back(many_count_req.done_cycle);
      many_count_val.push_back(int'(many_count_req.rdata[15:0]));
      many_count_req = null;
    end
    if (many_count_req == null && env.cycle % MANY_POLL == 0) begin
      many_count_req = env.apb.push(1'b0, env.reg_err_count[CRD_STALL_ERR], '0);
    end
  endfunction

  task many_poll_end();
    while (many_count_req != null && !many_count_req.done) wait_cycles(1);
    many_count_req = null;
  endtask

  // Records answers and ERR_COUNT[9] from the first answer of every port
  // with answered lanes until a port runs low or the window reaches its
  // length
  task many_window(int length, int limit, output longint window_start, output longint window_end);
    longint start = env.cycle;
    many_record_start();
    many_count_at.delete();
    many_count_val.delete();
    window_start = -1;
    window_end = -1;
    while (window_end < 0 && env.cycle < start + limit && !env.hung) begin
      bit all_answered = 1'b1;
      many_record();
      many_poll();
      foreach (many_port[i]) begin
        bit port_answered = 1'b0;
        if (!many_answered_lane(i)) continue;
        foreach (many_port[j]) begin
          if (many_port[j] == many_port[i] && many_answered_lane(j) && many_answer[j].size() != 0) port_answered = 1'b1;
        end
        if (!port_answered) all_answered = 1'b0;
      end
      if (window_start < 0 && all_answered) window_start = env.cycle;
      if (window_start >= 0 && env.cycle % 16 == 0 &&
          (many_left_least() < MANY_LOW || env.cycle >= window_start + length)) begin
        window_end = env.cycle;
      end
      wait_cycles(1);
    end
    many_poll_end();
    if (window_start < 0 || window_end < 0) begin
      csw_log::error($sformatf("the discards did not run (window %0d to %0d, %0d messages left)",
                               window_start, window_end, many_left_total()));
      window_start = 0;
      window_end = 0;
    end
  endtask

  // Every port with an answered lane discards at least once in every
  // period of the window, merging the lanes of a port
  function void many_check_rate(longint window_start, longint window_end, int period, string what);
    int worst_gap = 0;
    int worst_port = -1;
    int fewest = -1;
    int fewest_port = -1;
    bit [MAX_PORTS-1:0] done_ports = '0;
    foreach (many_port[i]) begin
      longint at[$];
      longint last = window_start;
      int     port = many_port[i];
      if (!many_answered_lane(i) || done_ports[port]) continue;
      done_ports[port] = 1'b1;
      foreach (many_port[j]) begin
        if (many_port[j] != port || !many_answered_lane(j)) continue;
        foreach (many_answer[j][k]) begin
          if (many_answer[j][k] >= window_start && many_answer[j][k] <= window_end) at.push_back(many_answer[j][k]);
        end
      end
      at.sort();
      foreach (at[k]) begin
        if (at[k] - last > worst_gap) begin
          worst_gap = at[k] - last;
          worst_port = port;
        end
        last = at[k];
      end
      if (window_end - last > worst_gap) begin
        worst_gap = window_end - last;
        worst_port = port;
      end
      if (fewest < 0 || at.size() < fewest) begin
        fewest = at.size();
        fewest_port = port;
      end
    end
    $display("STALL %s build %s: window %0d to %0d, longest wait between discards %0d cycles (port %0d), fewest discards %0d (port %0d), bound %0d cycles",
             what, cfg.name, window_start, window_end, worst_gap, worst_port, fewest, fewest_port, period);
    if (worst_gap > period + MANY_JITTER) begin
      csw_log::error($sformatf("%s: port %0d went %0d cycles without a discard, expected at most %0d and %0d cycles of jitter",
                               what, worst_port, worst_gap, period, MANY_JITTER));
    end
    if (fewest < (window_end - window_start) / period - 1) begin
      csw_log::error($sformatf("%s: port %0d discarded %0d messages in %0d cycles, expected at least %0d",
                               what, fewest_port, fewest, window_end - window_start,
                               (window_end - window_start) / period - 1));
    end
  endfunction

  // The switch logs at most one discard every 8 cycles
  function void many_check_log_rate(longint window_start, longint window_end, string what);
    for (int a = 0; a < many_count_at.size(); a++) begin
      if (many_count_at[a] < window_start) continue;
      for (int b = a + 1; b < many_count_at.size(); b++) begin
        longint span = many_count_at[b] - many_count_at[a];
        int     logged = many_count_val[b] - many_count_val[a];
        if (many_count_at[b] > window_end) break;
        if (logged > span / STALL_DISCARD_CYCLES + 1) begin
          csw_log::error($sformatf("%s: ERR_COUNT[9] rose by %0d from cycle %0d to %0d, more than one discard every 8 cycles",
                                   what, logged, many_count_at[a], many_count_at[b]));
          return;
        end
      end
    end
  endfunction

  // ERR_COUNT[9] over the window from the reads inside it
  function void many_log_span(longint window_start, longint window_end, output longint from,
                              output longint to, output int logged);
    int first = -1;
    int last = -1;
    foreach (many_count_at[i]) begin
      if (many_count_at[i] < window_start || many_count_at[i] > window_end) continue;
      if (first < 0) first = i;
      last = i;
    end
    if (first < 0 || last == first) begin
      from = window_start;
      to = window_start;
      logged = 0;
      return;
    end
    from = many_count_at[first];
    to = many_count_at[last];
    logged = many_count_val[last] - many_count_val[first];
  endfunction

  // Waits until the lanes given have had their class queued from cycle
  // since on and presented nothing of it on tx for MANY_STARVE_TICKS, so
  // each timer has counted past MANY_FIRE_TICKS while CRD_TIMEOUT is 0
  task many_starve(int lanes[$], int min_flits, longint since, int limit);
    longint starve_cycles = MANY_STARVE_TICKS * TICK_CYCLES;
    int     waited = 0;
    bit     ready;
    do begin
      wait_cycles(4);
      waited += 4;
      ready = 1'b1;
      foreach (lanes[i]) begin
        csw_port p = env.port[many_port[lanes[i]]];
        int      cls = many_cls[lanes[i]];
        longint  quiet = p.quiet_from[cls] > since ? p.quiet_from[cls] : since;
        if (p.rcvd_cls_flits[cls] < min_flits || env.cycle - quiet < starve_cycles) begin
          ready = 1'b0;
        end
      end
    end while (!ready && waited < limit);
    if (!ready) begin
      foreach (lanes[i]) begin
        int cls = many_cls[lanes[i]];
        $display("STALL port %0d: last flit or credit of class %0d in cycle %0d, %0d flits of it sent",
                 many_port[lanes[i]], cls, env.port[many_port[lanes[i]]].quiet_from[cls],
                 env.port[many_port[lanes[i]]].rcvd_cls_flits[cls]);
      end
      csw_log::error($sformatf("the classes to stall still moved %0d cycles after their partners stopped taking them",
                               waited));
    end
  endtask

  // Every starved timer fires on the first tick that sees the new
  // CRD_TIMEOUT, and nothing of those classes is on tx, so every port
  // stalls in the second cycle after that tick and one read of CRD_STALLED
  // shows them all. Then CRD_TIMEOUT goes back to 0, which leaves a
  // stalled class as it is and keeps every other timer from firing. With
  // no discard before, the capture holds the stall of the lowest port,
  // because stall events of one cycle are taken from the lowest tx port.
  task many_fire(int lanes[$], bit capture, string what);
    logic [31:0] value;
    logic [31:0] was_stalled;
    logic [31:0] mask;
    int          waited = 0;
    int          lowest = -1;
    apb_read(env.reg_crd_stalled, was_stalled);
    mask = was_stalled;
    foreach (lanes[i]) begin
      mask[many_port[lanes[i]]] = 1'b1;
      if (lowest < 0 || many_port[lanes[i]] < many_port[lowest]) lowest = lanes[i];
    end
    if (capture) apb_write(env.reg_err_cap_info, 32'h8000_0000);
    apb_write(env.reg_crd_timeout, MANY_FIRE_TICKS);
    do begin
      apb_read(env.reg_crd_stalled, value);
      waited += 4;
    end while (value == was_stalled && waited < 6 * TICK_CYCLES);
    apb_write(env.reg_crd_timeout, 0);
    if (value != mask) begin
      csw_log::error($sformatf("%s: first CRD_STALLED read that changed %08h, %0d cycles after the write of CRD_TIMEOUT, expected every new port at once (%08h)",
                               what, value, waited, mask));
    end
    apb_expect(env.reg_crd_stalled, mask, 32'hFFFF_FFFF, $sformatf("%s: CRD_STALLED", what));
    if (capture) begin
      expect_stall_capture(many_port[lowest], many_cls[lowest], $sformatf("%s: capture of the stalls", what));
    end
    foreach (lanes[i]) env.model.log_stall(many_port[lanes[i]], many_cls[lanes[i]], env.cycle);
    $display("STALL %s: CRD_STALLED %08h to %08h, read %0d cycles after the write", what, was_stalled,
             value, waited);
  endtask

  function void many_all_lanes(ref int lanes[$]);
    lanes.delete();
    foreach (many_port[i]) lanes.push_back(i);
  endfunction

  // The partners retrain their links, which ends the stalls, and the ports
  // take every class again
  task many_retrain(string what);
    csw_msg after[$];
    foreach (many_port[i]) begin
      for (int c = 0; c < NUM_CLASSES; c++) env.port[many_port[i]].sink_hold[c] = 1'b0;
      env.port[many_port[i]].partner_down_left = 12;
    end
    wait_cycles(3);
    foreach (many_port[i]) env.model.disarm_stall(many_port[i]);
    wait_cycles(40);
    apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF, $sformatf("%s: CRD_STALLED after the links retrained", what));
    foreach (many_port[i]) begin
      int op = many_cls[i] == CLS_SNP ? OP_SNP_CUR : (many_cls[i] == CLS_DAT ? OP_WR_POSTED : OP_RD_CUR);
      csw_msg m = plain_msg(op, many_port[i], many_cls[i] == CLS_DAT ? MAX_PAYLOAD_FLITS : 0);
      env.port[many_source[i]].send(m);
      after.push_back(m);
    end
    drain();
    foreach (after[i]) expect_port(after[i], int'(after[i].hdr.dst_id), $sformatf("%s: after the link retrained", what));
  endtask

  // Waits until every answered lane has discarded all it was sent
  task many_wait_done(int limit, string what);
    int waited = 0;
    while (many_left_total() != 0 && waited < limit && !env.hung) begin
      wait_cycles(16);
      waited += 16;
    end
    if (many_left_total() != 0) begin
      csw_log::error($sformatf("%s: %0d messages for the stalled ports neither delivered nor answered %0d cycles on",
                               what, many_left_total(), waited));
    end
  endtask

  // Credit stall of the snoop class on half the ports at once. Every
  // stalled port holds messages of one source only, whose tx carries only
  // their error responses, so the responses on a source's tx show when its
  // port discards. While all have messages left and every response queue
  // drains at once, the shared slot gives each port one discard in every
  // 8 * s cycles, and the switch logs at most one discard in 8 cycles
  // (interface specification, Credit stall).
  task test_stall_many_ports();
    int          count = cfg.num_ports / 2;
    int          burn = cfg.vcs_per_class + cfg.prot_credits + cfg.gen_credits;
    int          lanes[$];
    longint      window_start;
    longint      window_end;
    longint      sent_before[MAX_PORTS];
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    if (count > 8) count = 8;
    many_pairs(count, CLS_SNP);
    many_all_lanes(lanes);
    start_switch();
    set_sinks(0, 0);
    apb_write(env.reg_crd_timeout, 0);

    // The partners of the stalled ports keep every snoop, so the switch
    // spends its snoop credit there and the rest queue behind
    foreach (many_port[i]) begin
      env.model.arm_stall(many_port[i], NUM_CLASSES'(1) << CLS_SNP);
      env.port[many_port[i]].sink_hold[CLS_SNP] = 1'b1;
      many_send(i, '{OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR}, burn + MANY_QUEUE);
    end
    many_starve(lanes, cfg.gen_credits, env.cycle, 3000);
    many_fire(lanes, 1'b1, "snoop stall");

    // Credits that come back now end no stall, and no snoop leaves there
    foreach (many_port[i]) begin
      env.port[many_port[i]].sink_hold[CLS_SNP] = 1'b0;
      sent_before[i] = env.port[many_port[i]].rcvd_cls_flits[CLS_SNP];
    end
    many_window(1 << 20, STALL_DISCARD_CYCLES * count * MANY_QUEUE + 2000, window_start, window_end);
    many_check_rate(window_start, window_end, STALL_DISCARD_CYCLES * count, "snoop stall");
    many_check_log_rate(window_start, window_end, "snoop stall");
    foreach (many_port[i]) begin
      if (env.port[many_port[i]].rcvd_cls_flits[CLS_SNP] != sent_before[i]) begin
        csw_log::error($sformatf("snoop stall: port %0d sent %0d snoop flits while its snoop class was stalled",
                                 many_port[i], env.port[many_port[i]].rcvd_cls_flits[CLS_SNP] - sent_before[i]));
      end
    end

    many_wait_done(STALL_DISCARD_CYCLES * many_left_total() + 1000, "snoop stall");
    many_retrain("snoop stall");
    end_checks();
  endtask

  // Cycles the response queue of one source is kept full, and the cycles of
  // the slow partner that follows
  localparam int ROOM_HOLD = 400;
  localparam int ROOM_SLOW = 1200;
  localparam int ROOM_SLOW_GAP = 40;

  // Credit stall of the request class on several ports at once, with the
  // error responses sent to a port whose partner stops taking them. A slot
  // is given only while every port has room for another error response,
  // so once that queue is full no port discards, and the discards go on
  // when the partner takes responses again, slowly at first (interface
  // specification, Credit stall). Reads give a DATA_ERR of LINE_FLITS
  // payload flits and evictions a CMP_ERR, so both classes of error
  // response wait in the queue.
  task test_stall_response_room();
    int          count = cfg.num_ports / 2 - 1;
    int          burn = cfg.vcs_per_class + cfg.gen_credits;
    int          lanes[$];
    int          full_port;
    int          filler;
    int          waited;
    longint      held_flits[MAX_PORTS];
    logic [31:0] held_count;
    logic [31:0] value;
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    if (count > 8) count = 8;
    many_pairs(count, CLS_REQ);
    many_all_lanes(lanes);
    filler = many_port[count - 1] + 1;
    full_port = many_source[0];
    start_switch();
    set_sinks(0, 0);
    apb_write(env.reg_crd_timeout, 0);

    foreach (many_port[i]) begin
      env.model.arm_stall(many_port[i], NUM_CLASSES'(1) << CLS_REQ);
      env.port[many_port[i]].sink_hold[CLS_REQ] = 1'b1;
      many_send(i, '{OP_RD_CUR, OP_CLEAN_EVICT}, burn + MANY_QUEUE);
    end
    many_starve(lanes, cfg.gen_credits, env.cycle, 3000);
    many_fire(lanes, 1'b1, "request stall");
    foreach (many_port[i]) env.port[many_port[i]].sink_hold[CLS_REQ] = 1'b0;
    wait_cycles(200);

    // The partner of the first source keeps its responses and data, and a
    // stream of responses from the filler takes the credit the switch holds
    // there, so the error responses for that port stay in its queue
    env.port[full_port].sink_hold[CLS_RSP] = 1'b1;
    env.port[full_port].sink_hold[CLS_DAT] = 1'b1;
    for (int k = 0; k < cfg.num_vcs + cfg.prot_credits + cfg.gen_credits; k++) begin
      env.port[filler].send(plain_msg(OP_RSP_I, full_port));
    end
    waited = 0;
    while ((env.port[full_port].sw_prot != 0 || env.port[full_port].sw_gen != 0) && waited < 1000) begin
      wait_cycles(1);
      waited++;
    end
    if (env.port[full_port].sw_prot != 0 || env.port[full_port].sw_gen != 0) begin
      csw_log::error($sformatf("request stall: the switch still holds %0d protected and %0d general credits of port %0d after %0d cycles",
                               env.port[full_port].sw_prot, env.port[full_port].sw_gen, full_port, waited));
    end

    // The first stalled port discards from that source in its turns until
    // the queue is full, and from then on no port discards
    wait_cycles(3 * STALL_DISCARD_CYCLES * count + 100);
    apb_read(env.reg_err_count[CRD_STALL_ERR], held_count);
    wait_cycles(40);
    foreach (many_source[i]) held_flits[i] = env.port[many_source[i]].rcvd_flits;
    wait_cycles(ROOM_HOLD);
    apb_read(env.reg_err_count[CRD_STALL_ERR], value);
    $display("STALL request stall build %s: %0d ports stalled, ERR_COUNT[9] %0d and %0d across %0d cycles with the responses of port %0d held, %0d messages left",
             cfg.name, count, held_count[15:0], value[15:0], ROOM_HOLD + 40, full_port, many_left_total());
    if (value[15:0] != held_count[15:0]) begin
      csw_log::error($sformatf("request stall: ERR_COUNT[9] rose from %0d to %0d while the error-response queue of port %0d was full",
                               held_count[15:0], value[15:0], full_port));
    end
    foreach (many_source[i]) begin
      if (i == 0) continue;
      if (env.port[many_source[i]].rcvd_flits != held_flits[i]) begin
        csw_log::error($sformatf("request stall: %0d error-response flits left on port %0d while the error-response queue of port %0d was full",
                                 env.port[many_source[i]].rcvd_flits - held_flits[i], many_source[i], full_port));
      end
    end
    apb_expect(env.reg_crd_stalled, many_mask(), 32'hFFFF_FFFF, "request stall: CRD_STALLED with a full response queue");

    // A slow partner lets one credit back every ROOM_SLOW_GAP cycles, and
    // the discards go on at its pace
    env.port[full_port].crd_gap = ROOM_SLOW_GAP;
    env.port[full_port].sink_hold[CLS_RSP] = 1'b0;
    env.port[full_port].sink_hold[CLS_DAT] = 1'b0;
    held_count = value;
    wait_cycles(ROOM_SLOW);
    apb_read(env.reg_err_count[CRD_STALL_ERR], value);
    $display("STALL request stall: ERR_COUNT[9] rose by %0d in %0d cycles with a slow partner on port %0d",
             value[15:0] - held_count[15:0], ROOM_SLOW, full_port);
    if (value[15:0] < held_count[15:0] + 2) begin
      csw_log::error($sformatf("request stall: ERR_COUNT[9] rose by %0d in %0d cycles with a slow partner on port %0d, expected the discards to go on",
                               value[15:0] - held_count[15:0], ROOM_SLOW, full_port));
    end
    if (value[15:0] > held_count[15:0] + ROOM_SLOW / STALL_DISCARD_CYCLES + 1) begin
      csw_log::error($sformatf("request stall: ERR_COUNT[9] rose by %0d in %0d cycles, more than one discard every 8 cycles",
                               value[15:0] - held_count[15:0], ROOM_SLOW));
    end
    env.port[full_port].crd_gap = 0;

    many_wait_done(STALL_DISCARD_CYCLES * MAX_MSG_FLITS * many_left_total() + 2000, "request stall");
    many_retrain("request stall");
    end_checks();
  endtask

  // Length of each measured window of the mixed test, and the snoops,
  // requests and data messages queued beyond what the credit takes
  localparam int MIXED_WINDOW = 640;
  localparam int MIXED_SNOOPS = 100;
  localparam int MIXED_REQUESTS = 40;
  localparam int MIXED_DATA = 28;

  // Data messages discarded in a window, from the discards logged less the
  // answers seen, against the slots a port gets: one flit a slot, so a
  // five-flit message takes five turns of its port
  function void mixed_check_data(longint window_start, longint window_end, int ports, string what);
    longint from;
    longint to;
    int     logged;
    int     answers = 0;
    int     slots;
    int     data;
    many_log_span(window_start, window_end, from, to, logged);
    foreach (many_port[i]) if (many_answered_lane(i)) answers += many_answers_in(i, from, to);
    data = logged - answers;
    slots = (to - from) / (STALL_DISCARD_CYCLES * ports);
    $display("STALL %s: %0d discards logged from cycle %0d to %0d, %0d of them answered, so %0d data messages in about %0d turns of the data port",
             what, logged, from, to, answers, data, slots);
    if (to - from < MIXED_WINDOW / 2) begin
      csw_log::error($sformatf("%s: ERR_COUNT[9] read over %0d cycles only", what, to - from));
    end
    if (data > (slots + 1) / MAX_MSG_FLITS + 2 || data < (slots - 1) / MAX_MSG_FLITS - 2) begin
      csw_log::error($sformatf("%s: %0d data messages of %0d flits discarded in %0d cycles with %0d ports stalled, expected %0d turns of one flit each",
                               what, data, MAX_MSG_FLITS, to - from, ports, slots));
    end
  endfunction

  // Waits until no discard has been logged for a while, which with one
  // port left stalled means it has nothing left
  task mixed_wait_log_quiet(int limit);
    logic [31:0] last;
    logic [31:0] value;
    int          still = 0;
    int          waited = 0;
    apb_read(env.reg_err_count[CRD_STALL_ERR], last);
    while (still < 200 && waited < limit) begin
      wait_cycles(20);
      waited += 24;
      apb_read(env.reg_err_count[CRD_STALL_ERR], value);
      if (value == last) still += 24;
      else still = 0;
      last = value;
    end
    if (still < 200) csw_log::error($sformatf("ERR_COUNT[9] still rising %0d cycles on", waited));
  endtask

  // Several classes and ports stall while others discard (interface
  // specification, Credit stall). Port 1 stalls in the data class with
  // five-flit messages, whose discards are only logged, and port 3 in the
  // snoop class, in one cycle. While both discard, the request class of
  // port 3 and of port 5 stall in one cycle, so port 3 then has two
  // stalled classes and the slot goes round three ports. The stall events
  // of a port wait for its own discards, and every event is counted.
  task test_stall_mixed_classes();
    int          first[$] = '{0, 1};
    int          second[$] = '{2, 3};
    int          burn = cfg.vcs_per_class + cfg.prot_credits + cfg.gen_credits;
    int          data_port = 1;
    int          shared_port = 3;
    int          request_port = 5;
    longint      window_start;
    longint      window_end;
    longint      data_flits;
    longint      snoop_flits;
    longint      request_flits[MAX_PORTS];
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    many_port.delete();
    many_source.delete();
    many_cls.delete();
    many_lane(data_port, 0, CLS_DAT);
    many_lane(shared_port, 2, CLS_SNP);
    many_lane(shared_port, 4, CLS_REQ);
    many_lane(request_port, 6, CLS_REQ);
    many_off[2] = 1'b1;
    many_off[3] = 1'b1;
    start_switch();
    set_sinks(0, 0);
    apb_write(env.reg_crd_timeout, 0);

    // Data and snoops stall together. The partner of port 3 keeps
    // everything, so no credit comes back there for its requests later.
    env.model.arm_stall(data_port, NUM_CLASSES'(1) << CLS_DAT);
    env.model.arm_stall(shared_port, (NUM_CLASSES'(1) << CLS_SNP) | (NUM_CLASSES'(1) << CLS_REQ));
    env.model.arm_stall(request_port, NUM_CLASSES'(1) << CLS_REQ);
    for (int c = 0; c < NUM_CLASSES; c++) env.port[shared_port].sink_hold[c] = 1'b1;
    env.port[data_port].sink_hold[CLS_DAT] = 1'b1;
    many_send(0, '{OP_WR_POSTED}, burn / MAX_MSG_FLITS + 2 + MIXED_DATA, MAX_PAYLOAD_FLITS);
    many_send(1, '{OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR}, burn + MIXED_SNOOPS);
    many_starve(first, cfg.gen_credits, env.cycle, 3000);
    many_fire(first, 1'b1, "data and snoop stall");
    env.port[data_port].sink_hold[CLS_DAT] = 1'b0;
    data_flits = env.port[data_port].rcvd_cls_flits[CLS_DAT];
    snoop_flits = env.port[shared_port].rcvd_cls_flits[CLS_SNP];

    // Two ports discard, the data port one flit in each of its turns
    many_window(MIXED_WINDOW, 3 * MIXED_WINDOW, window_start, window_end);
    many_check_rate(window_start, window_end, 2 * STALL_DISCARD_CYCLES, "data and snoop stall");
    many_check_log_rate(window_start, window_end, "data and snoop stall");
    mixed_check_data(window_start, window_end, 2, "data and snoop stall");

    // Requests for ports 3 and 5, whose timers fire together while ports 1
    // and 3 discard
    env.port[request_port].sink_hold[CLS_REQ] = 1'b1;
    many_send(2, '{OP_CLEAN_EVICT}, cfg.vcs_per_class + MIXED_REQUESTS);
    many_send(3, '{OP_CLEAN_EVICT}, cfg.vcs_per_class + cfg.gen_credits + MIXED_REQUESTS);
    many_off[2] = 1'b0;
    many_off[3] = 1'b0;
    many_starve(second, 0, env.cycle + 20, 3000);
    many_fire(second, 1'b0, "request stall beside the discards");
    for (int c = 0; c < NUM_CLASSES; c++) env.port[shared_port].sink_hold[c] = 1'b0;
    env.port[request_port].sink_hold[CLS_REQ] = 1'b0;
    foreach (second[i]) request_flits[second[i]] = env.port[many_port[second[i]]].rcvd_cls_flits[CLS_REQ];

    // Three ports discard, port 3 in two classes on one turn
    many_window(MIXED_WINDOW, 3 * MIXED_WINDOW, window_start, window_end);
    many_check_rate(window_start, window_end, 3 * STALL_DISCARD_CYCLES, "three ports stalled");
    many_check_log_rate(window_start, window_end, "three ports stalled");
    mixed_check_data(window_start, window_end, 3, "three ports stalled");

    // Nothing of a stalled class left on tx
    many_wait_done(STALL_DISCARD_CYCLES * 3 * many_left_total() + 1000, "mixed stalls");
    mixed_wait_log_quiet(STALL_DISCARD_CYCLES * MAX_MSG_FLITS * (MIXED_DATA + burn / MAX_MSG_FLITS + 2) + 1000);
    if (env.port[data_port].rcvd_cls_flits[CLS_DAT] != data_flits) begin
      csw_log::error($sformatf("mixed stalls: port %0d sent %0d data flits while its data class was stalled",
                               data_port, env.port[data_port].rcvd_cls_flits[CLS_DAT] - data_flits));
    end
    if (env.port[shared_port].rcvd_cls_flits[CLS_SNP] != snoop_flits) begin
      csw_log::error($sformatf("mixed stalls: port %0d sent %0d snoop flits while its snoop class was stalled",
                               shared_port, env.port[shared_port].rcvd_cls_flits[CLS_SNP] - snoop_flits));
    end
    foreach (second[i]) begin
      int port = many_port[second[i]];
      if (env.port[port].rcvd_cls_flits[CLS_REQ] != request_flits[second[i]]) begin
        csw_log::error($sformatf("mixed stalls: port %0d sent %0d request flits while its request class was stalled",
                                 port, env.port[port].rcvd_cls_flits[CLS_REQ] - request_flits[second[i]]));
      end
    end
    apb_expect(env.reg_crd_stalled, many_mask(), 32'hFFFF_FFFF, "mixed stalls: CRD_STALLED before the links retrain");
    many_retrain("mixed stalls");
    end_checks();
  endtask

  // Port and source of stall_bit_cycle, the requests queued beyond the
  // credit in each round, and the cycles the partner holds its link down
  localparam int BIT_PORT = 5;
  localparam int BIT_SOURCE = 0;
  localparam int BIT_EXTRA = 4;
  localparam int BIT_DOWN = 12;

  // The request class of port 5 stalls, and its partner lowers
  // link_ready_i in cycle t and holds it low. The switch sees the link
  // down in t + 1 and the stall ends in t + 2, when bit 5 of CRD_STALLED
  // clears (interface specification, Credit stall). A read returns the
  // register as it is in its setup cycle (Registers), so 1 for a setup in t
  // or t + 1, and 0 from t + 2 on. Each round places one read, with its
  // setup in t to t + 3.
  // The set edge is not checked, because the tick on which a timer fires
  // is not seen at the pins.
  task test_stall_bit_cycle();
    int      offsets[$] = '{1, 2, 0, 3, 2, 1};
    int      lanes[$] = '{0};
    int      burn = cfg.vcs_per_class + cfg.gen_credits;
    csw_port partner = env.port[BIT_PORT];
    csw_msg  after;
    if (NUM_ERR_TYPES <= CRD_STALL_ERR) begin
      csw_log::error("this build logs no credit stall (no error type 9)");
      return;
    end
    many_port.delete();
    many_source.delete();
    many_cls.delete();
    many_lane(BIT_PORT, BIT_SOURCE, CLS_REQ);
    start_switch();
    set_sinks(0, 0);
    apb_write(env.reg_crd_timeout, 0);

    foreach (offsets[round]) begin
      longint      sent = partner.rcvd_cls_flits[CLS_REQ];
      longint      t;
      longint      setup;
      logic [31:0] value;
      bit          expected;
      string       what = $sformatf("round %0d", round);

      // The partner keeps every request, so the switch spends its request
      // credit and the rest wait until the class stalls
      env.model.arm_stall(BIT_PORT, NUM_CLASSES'(1) << CLS_REQ);
      partner.sink_hold[CLS_REQ] = 1'b1;
      many_msgs[0].delete();
      many_send(0, '{OP_RD_CUR, OP_CLEAN_EVICT}, burn + BIT_EXTRA);
      many_starve(lanes, sent + cfg.gen_credits, env.cycle, 3000);
      many_fire(lanes, 1'b1, what);
      partner.sink_hold[CLS_REQ] = 1'b0;
      many_wait_done(STALL_DISCARD_CYCLES * (burn + BIT_EXTRA) + 1000, what);
      apb_expect(env.reg_crd_stalled, 32'h1 << BIT_PORT, 32'hFFFF_FFFF,
                 $sformatf("%s: CRD_STALLED before the link drop", what));

      // Link down from the next cycle on, and one read placed against it
      t = env.cycle + 1;
      partner.partner_down_left = BIT_DOWN;
      setup = t + offsets[round];
      expected = offsets[round] < 2;
      apb_read_at(env.reg_crd_stalled, setup, value);
      if (partner.down_cycle != t) begin
        csw_log::error($sformatf("%s: link_ready_i[%0d] seen low from cycle %0d, expected %0d", what, BIT_PORT,
                                 partner.down_cycle, t));
      end
      $display("STALL bit cycle build %s %s: link_ready_i[%0d] low from cycle %0d, CRD_STALLED read with setup in %0d and access in %0d, bit %0d read %b, expected %0d",
               cfg.name, what, BIT_PORT, t, setup, setup + 1, BIT_PORT, value[BIT_PORT], expected);
      if (value[BIT_PORT] !== expected) begin
        csw_log::error($sformatf("%s: link_ready_i[%0d] low from cycle %0d, CRD_STALLED read with setup in cycle %0d and access in %0d returned bit %0d = %b, expected %0d (CRD_STALLED %08h)",
                                 what, BIT_PORT, t, setup, setup + 1, BIT_PORT, value[BIT_PORT], expected,
                                 value));
      end

      // The stall has ended, and the port takes requests again once its
      // link is up
      while (env.cycle < t + 2) wait_cycles(1);
      env.model.disarm_stall(BIT_PORT);
      wait_links_up();
      wait_cycles(40);
      apb_expect(env.reg_crd_stalled, 32'h0, 32'hFFFF_FFFF,
                 $sformatf("%s: CRD_STALLED after the link retrained", what));
    end

    after = plain_msg(OP_RD_CUR, BIT_PORT);
    env.port[BIT_SOURCE].send(after);
    drain();
    expect_port(after, BIT_PORT, "request after the last retrain");
    end_checks();
  endtask
