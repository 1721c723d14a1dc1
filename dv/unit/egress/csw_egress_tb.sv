// Directed unit testbench of csw_egress: the credit-stall timeouts, the credit hold and the order of a slice's DATA_ERR

module csw_egress_tb
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter int unsigned FLIT_W = 256,
    parameter int unsigned PORT_ID = 2
);

  localparam int NUM_VCS = NUM_CLASSES * VCS_PER_CLASS;
  localparam int LINE = LINE_BITS / FLIT_W;
  localparam int TIMEOUT_TICKS = 2;

  logic clk;
  logic rst_n;
  logic link_up;
  logic tick;
  fab_meta_t fab_meta;
  logic [FLIT_W-1:0] fab_data;
  buf_crd_t buf_crd;
  logic tx_valid;
  logic [FLIT_W-1:0] tx_data;
  side_t tx_side;
  logic tx_crd_valid;
  crd_t tx_crd;
  logic [5:0] egr_credit[NUM_PORTS][NUM_CLASSES];
  csr_ctrl_t csr;
  gen_msg_t turn_msg;
  logic turn_ready;
  gen_msg_t snp_msg[NUM_SLICES];
  logic [1:0] snp_cancel[NUM_SLICES];
  logic snp_pop[NUM_SLICES];
  gen_msg_t rsp_msg[NUM_SLICES];
  logic rsp_ready[NUM_SLICES];
  logic stall_slot;
  stall_rsp_t stall_rsp_out;
  stall_rsp_t stall_rsp_in;
  logic stall_room;
  logic stalled;
  depart_t depart;
  err_evt_t err;
  logic tx_flit;

  csw_egress #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W       (FLIT_W),
      .PORT_ID      (PORT_ID)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .rst_pin_ni    (rst_n),
      .link_up_i     (link_up),
      .cmp_hold_i    (1'b0),
      .tick_i        (tick),
      .fab_meta_i    (fab_meta),
      .fab_data_i    (fab_data),
      .buf_crd_o     (buf_crd),
      .tx_valid_o    (tx_valid),
      .tx_data_o     (tx_data),
      .tx_side_o     (tx_side),
      .tx_crd_valid_i(tx_crd_valid),
      .tx_crd_i      (tx_crd),
      .egr_credit_o  (egr_credit),
      .csr_i         (csr),
      .turn_msg_i    (turn_msg),
      .turn_ready_o  (turn_ready),
      .snp_msg_i     (snp_msg),
      .snp_cancel_i  (snp_cancel),
      .snp_pop_o     (snp_pop),
      .rsp_msg_i     (rsp_msg),
      .rsp_ready_o   (rsp_ready),
      .stall_slot_i  (stall_slot),
      .stall_rsp_o   (stall_rsp_out),
      .stall_rsp_i   (stall_rsp_in),
      .stall_room_o  (stall_room),
      .stalled_o     (stalled),
      .depart_o      (depart),
      .err_o         (err),
      .tx_flit_o     (tx_flit)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string test_name;
  int seed;
  int errors;
  longint cycle;

  task automatic fail(string what);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // Tick every 16 cycles, and the discard slot every 8 cycles while stalled,
  // as the top gives them
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
  end

  always_comb begin
    tick = cycle % TICK_CYCLES == 0;
    stall_slot = stalled && cycle % STALL_SLOT_CYCLES == 3;
  end

  // What leaves
  hdr_t tx_headers[$];
  hdr_t departed[$];
  err_evt_t events[$];
  stall_rsp_t responses[$];
  int tx_flits;
  int buf_credits;
  int tx_rem[NUM_CLASSES];
  longint last_tx;
  int tx_per_class[NUM_CLASSES];
  int snp_pops;

  always @(posedge clk) begin
    if (rst_n) begin
      if (tx_valid) begin
        tx_flits++;
        last_tx = cycle;
        tx_per_class[tx_side.cls]++;
        if (tx_rem[tx_side.cls] == 0) begin
          tx_headers.push_back(hdr_t'(tx_data[HDR_W-1:0]));
          tx_rem[tx_side.cls] = int'(hdr_t'(tx_data[HDR_W-1:0]).len);
        end else begin
          tx_rem[tx_side.cls]--;
        end
      end
      if (depart.valid) departed.push_back(depart.hdr);
      if (err.valid) events.push_back(err);
      if (stall_rsp_out.valid) responses.push_back(stall_rsp_out);
      if (buf_crd.valid) buf_credits++;
      if (snp_pop[0]) snp_pops++;
    end
  end

  // Drive helpers, inputs change one unit after the edge
  task automatic step(int n = 1);
    repeat (n) @(posedge clk);
    #1;
  endtask

  function automatic hdr_t make_hdr(opcode_e opcode, int src, int txn, int len);
    hdr_t hdr;
    hdr = '0;
    hdr.opcode = opcode;
    hdr.dst_id = NODE_W'(40);
    hdr.src_id = NODE_W'(src);
    hdr.txn_id = TXN_W'(txn);
    hdr.addr = ADDR_W'(64'h1000 + txn);
    hdr.len = LEN_W'(len);
    hdr.orig_id = NODE_W'(src + 1);
    return hdr;
  endfunction

  // One message from the fabric, one flit per cycle
  task automatic send(hdr_t hdr, int src_port);
    for (int k = 0; k <= int'(hdr.len); k++) begin
      fab_meta = '0;
      fab_meta.valid = 1'b1;
      fab_meta.src_port = PORT_W'(src_port);
      fab_meta.dst_port = PORT_W'(PORT_ID);
      fab_meta.cls = opcode_class(hdr.opcode);
      fab_meta.vc = '0;
      fab_meta.head = k == 0;
      fab_meta.last = k == int'(hdr.len);
      fab_data = '0;
      if (k == 0) fab_data[HDR_W-1:0] = hdr;
      else fab_data = {(FLIT_W / 32) {32'(k)}};
      step();
    end
    fab_meta = '0;
  endtask

  task automatic give_credit(pool_e pool, cls_e cls, int count);
    repeat (count) begin
      tx_crd_valid = 1'b1;
      tx_crd = '0;
      tx_crd.pool = pool;
      tx_crd.cls = cls;
      step();
    end
    tx_crd_valid = 1'b0;
  endtask

  function automatic bit same_msg(hdr_t a, hdr_t b);
    return a.opcode == b.opcode && a.src_id == b.src_id && a.txn_id == b.txn_id;
  endfunction

  // Expected error response for a discarded request or snoop
  function automatic void check_response(stall_rsp_t rsp, hdr_t msg, int src_port);
    opcode_e want;
    cls_e want_cls;
    int want_len;
    want = opcode_class(msg.opcode) == CLS_SNP ? OP_RSP_ERR :
        (msg.opcode == OP_CLEAN_EVICT ? OP_CMP_ERR : OP_DATA_ERR);
    want_cls = want == OP_DATA_ERR ? CLS_DAT : CLS_RSP;
    want_len = want == OP_DATA_ERR ? LINE : 0;
    if (rsp.port != PORT_W'(src_port) || rsp.cls != want_cls || rsp.hdr.opcode != want ||
        rsp.hdr.dst_id != msg.src_id || rsp.hdr.src_id != NODE_SWITCH ||
        rsp.hdr.txn_id != msg.txn_id || rsp.hdr.addr != msg.addr ||
        rsp.hdr.orig_id != msg.orig_id || rsp.hdr.status != ST_TIMEOUT ||
        int'(rsp.hdr.len) != want_len ||
        rsp.hdr.agent_mask != (want == OP_RSP_ERR ? '1 : '0)) begin
      fail($sformatf("response %p for %s from port %0d", rsp, msg.opcode.name(), src_port));
    end
  endfunction

  task automatic run_stall();
    hdr_t waiting[$];
    int waiting_port[$];
    int waiting_flits;
    int tx_before;
    longint stall_cycle;
    hdr_t late;
    int found;

    // Two requests go out on two general credits
    give_credit(POOL_GEN, CLS_RSP, 4);
    send(make_hdr(OP_RD_SHARED, 1, 1, 0), 1);
    send(make_hdr(OP_RD_SHARED, 1, 2, 0), 1);
    step(10);
    if (tx_headers.size() != 2) fail($sformatf("%0d messages on tx, expected 2", tx_headers.size()));

    // Two more take the last credits, the rest wait
    send(make_hdr(OP_RD_OWN, 3, 3, 0), 3);
    send(make_hdr(OP_CLEAN_EVICT, 4, 4, 0), 4);
    waiting = '{make_hdr(OP_SNP_INV, 5, 5, 0), make_hdr(OP_WR_POSTED, 6, 6, 2),
                make_hdr(OP_RSP_I, 7, 7, 0), make_hdr(OP_RD_CUR, 1, 8, 0),
                make_hdr(OP_RD_SHARED, 0, 9, 0)};
    waiting_port = '{5, 6, 7, 1, 0};
    waiting_flits = 0;
    foreach (waiting[i]) begin
      send(waiting[i], waiting_port[i]);
      waiting_flits += 1 + int'(waiting[i].len);
    end
    step(10);
    if (tx_headers.size() != 4) fail($sformatf("%0d messages on tx, expected 4", tx_headers.size()));
    if (stalled) fail("stalled while credit still came");

    // The timer fires between 2 and 3 ticks after the last tx flit, and
    // the port is stalled two cycles later
    while (!stalled && cycle < last_tx + 200) step();
    stall_cycle = cycle;
    if (!stalled) fail("no stall");
    if (stall_cycle - last_tx > (TIMEOUT_TICKS + 1) * TICK_CYCLES + 3)
      fail($sformatf("stall %0d cycles after the last tx flit", stall_cycle - last_tx));
    if (stall_cycle - last_tx < TIMEOUT_TICKS * TICK_CYCLES)
      fail($sformatf("stall only %0d cycles after the last tx flit", stall_cycle - last_tx));
    // Every class has a message waiting without credit, so each stalls on
    // its own, at most a tick apart, with one event each
    step(TICK_CYCLES + 4);
    if (dut.stall_q != '1) fail($sformatf("stalled classes %b, expected all", dut.stall_q));
    for (int c = 0; c < NUM_CLASSES; c++) begin
      found = 0;
      foreach (events[j])
        if (events[j].etype == ERR_CRD_STALL && events[j].hdr == '0 &&
            events[j].port == PORT_W'(PORT_ID) && events[j].cls == cls_e'(c))
          found++;
      if (found != 1) fail($sformatf("%0d stall events of class %0d", found, c));
    end

    // A credit while stalled is counted without a report and ends nothing
    give_credit(POOL_DED, CLS_REQ, 1);

    // Discards at one flit a slot, 8 cycles apart
    tx_before = tx_headers.size();
    step(STALL_SLOT_CYCLES * (waiting_flits + 4));
    if (tx_headers.size() != tx_before) fail("flit on tx while stalled");
    if (!stalled) fail("stall ended without a link drop");
    if (departed.size() != 4 + waiting.size())
      fail($sformatf("%0d departures, expected %0d", departed.size(), 4 + waiting.size()));
    if (events.size() != NUM_CLASSES + waiting.size())
      fail($sformatf("%0d events, expected %0d", events.size(), NUM_CLASSES + waiting.size()));
    foreach (waiting[i]) begin
      found = 0;
      foreach (departed[j]) if (same_msg(departed[j], waiting[i])) found++;
      if (found != 1) fail($sformatf("%s txn %0d departed %0d times", waiting[i].opcode.name(),
                                     waiting[i].txn_id, found));
      found = 0;
      foreach (events[j])
        if (events[j].etype == ERR_CRD_STALL && events[j].hdr == waiting[i]) found++;
      if (found != 1) fail($sformatf("%s txn %0d logged %0d times", waiting[i].opcode.name(),
                                     waiting[i].txn_id, found));
      found = 0;
      foreach (responses[j]) begin
        if (responses[j].hdr.txn_id == waiting[i].txn_id) begin
          found++;
          check_response(responses[j], waiting[i], waiting_port[i]);
        end
      end
      if (found != (opcode_class(waiting[i].opcode) inside {CLS_REQ, CLS_SNP} ? 1 : 0))
        fail($sformatf("%s txn %0d answered %0d times", waiting[i].opcode.name(),
                       waiting[i].txn_id, found));
    end
    if (buf_credits != 4 + waiting_flits)
      fail($sformatf("%0d buffer credits, expected %0d", buf_credits, 4 + waiting_flits));

    // A message granted to the stalled port is discarded as it arrives
    late = make_hdr(OP_RD_OWN, 2, 10, 0);
    send(late, 6);
    step(4 * STALL_SLOT_CYCLES);
    if (responses.size() != 4 || responses[3].hdr.txn_id != late.txn_id)
      fail("message granted while stalled not answered");
    else check_response(responses[3], late, 6);

    // A link drop ends the stall, and after the allotment the port sends
    step();
    link_up = 1'b0;
    step(3);
    if (stalled) fail("stall survived the link drop");
    step();
    link_up = 1'b1;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      tx_crd_valid = 1'b1;
      tx_crd = '0;
      tx_crd.pool = POOL_DED;
      tx_crd.cls = cls_e'(vc / VCS_PER_CLASS);
      tx_crd.vc = VC_W'(vc % VCS_PER_CLASS);
      step();
    end
    tx_crd_valid = 1'b0;
    give_credit(POOL_GEN, CLS_RSP, 8);
    give_credit(POOL_PROT, CLS_RSP, 8);
    tx_before = tx_headers.size();

    // A response that another port made for a message from this port
    stall_rsp_in = '0;
    stall_rsp_in.valid = 1'b1;
    stall_rsp_in.port = PORT_W'(PORT_ID);
    stall_rsp_in.cls = CLS_DAT;
    stall_rsp_in.hdr = make_hdr(OP_DATA_ERR, 62, 11, LINE);
    step();
    stall_rsp_in = '0;
    send(make_hdr(OP_RD_SHARED, 1, 12, 0), 1);
    step(20);
    if (tx_headers.size() != tx_before + 2)
      fail($sformatf("%0d messages on tx after the link came back, expected 2",
                     tx_headers.size() - tx_before));
    if (events.size() != NUM_CLASSES + waiting.size() + 1) fail("events after the stall ended");
  endtask


  // One cycle of a partner that returns the credit of every tx flit of the
  // classes in answer, in the pool the flit spent, and of a fabric that
  // offers the given single-flit message (none when hdr is zero)
  crd_t partner_owed[$];
  longint last_credit[NUM_CLASSES];

  task automatic partner_cycle(logic [NUM_CLASSES-1:0] answer, hdr_t hdr, int src_port);
    fab_meta = '0;
    fab_data = '0;
    if (hdr != '0) begin
      fab_meta.valid = 1'b1;
      fab_meta.src_port = PORT_W'(src_port);
      fab_meta.dst_port = PORT_W'(PORT_ID);
      fab_meta.cls = opcode_class(hdr.opcode);
      fab_meta.head = 1'b1;
      fab_meta.last = 1'b1;
      fab_data[HDR_W-1:0] = hdr;
    end
    tx_crd_valid = partner_owed.size() != 0;
    tx_crd = tx_crd_valid ? partner_owed.pop_front() : '0;
    if (tx_crd_valid) last_credit[tx_crd.cls] = cycle;
    step();
    if (tx_valid && answer[tx_side.cls]) begin
      partner_owed.push_back('{cls: tx_side.cls, vc: tx_side.vc, pool: tx_side.pool});
    end
    fab_meta = '0;
    tx_crd_valid = 1'b0;
  endtask

  // The stall event names the port and the class whose timer fired
  task automatic check_stall_event(cls_e cls);
    if (events.size() < 1 || events[0].etype != ERR_CRD_STALL || events[0].hdr != '0 ||
        events[0].port != PORT_W'(PORT_ID) || events[0].cls != cls)
      fail($sformatf("stall event missing or wrong, %0d events, first %p, expected class %s",
                     events.size(), events.size() ? events[0] : '0, cls.name()));
  endtask

  // A waiting request with no request credit, while the partner answers
  // responses and keeps the response credit coming. A protected credit that
  // names the request class restarts the request timer even though a
  // request cannot use it, and once those stop the port stalls on the
  // request class.
  task automatic run_class_stall();
    hdr_t request;
    longint restart;
    longint stall_cycle;
    int rsp_before;
    int txn;
    int found;

    give_credit(POOL_DED, CLS_RSP, 1);
    request = make_hdr(OP_RD_SHARED, 1, 1, 0);
    send(request, 1);

    // Request-class credits the request cannot spend, every 20 cycles
    txn = 100;
    for (int i = 0; i < 12 * TICK_CYCLES; i++) begin
      hdr_t offer;
      offer = i % 6 == 0 ? make_hdr(OP_RSP_I, 7, txn++, 0) : '0;
      if (i % 20 == 10) partner_owed.push_back('{cls: CLS_REQ, vc: '0, pool: POOL_PROT});
      partner_cycle(4'b0100, offer, 7);
    end
    restart = last_credit[CLS_REQ];
    if (stalled) fail("stalled while request credit still came");
    if (tx_per_class[CLS_REQ] != 0) fail("request sent without credit");
    if (tx_per_class[CLS_RSP] < 12 * TICK_CYCLES / 6 - 2)
      fail($sformatf("only %0d responses sent", tx_per_class[CLS_RSP]));

    // Only response credit from here on
    rsp_before = tx_per_class[CLS_RSP];
    while (!stalled && cycle < restart + 200) begin
      partner_cycle(4'b0100, (cycle % 6 == 0) ? make_hdr(OP_RSP_I, 7, txn++, 0) : '0, 7);
    end
    stall_cycle = cycle;
    if (!stalled) fail("no stall on the request class");
    if (stall_cycle - restart > (TIMEOUT_TICKS + 1) * TICK_CYCLES + 4)
      fail($sformatf("stall %0d cycles after the last request credit", stall_cycle - restart));
    if (stall_cycle - restart < TIMEOUT_TICKS * TICK_CYCLES)
      fail($sformatf("stall only %0d cycles after the last request credit", stall_cycle - restart));
    if (tx_per_class[CLS_RSP] <= rsp_before) fail("responses stopped before the stall");

    // The request is discarded and answered, and everything is logged
    step(8 * STALL_SLOT_CYCLES);
    check_stall_event(CLS_REQ);
    found = 0;
    foreach (events[j])
      if (events[j].etype == ERR_CRD_STALL && events[j].hdr == request && events[j].cls == CLS_REQ)
        found++;
    if (found != 1) fail($sformatf("discarded request logged %0d times", found));
    found = 0;
    foreach (responses[j]) begin
      if (responses[j].hdr.txn_id == request.txn_id) begin
        found++;
        check_response(responses[j], request, 1);
      end
    end
    if (found != 1) fail($sformatf("discarded request answered %0d times", found));
  endtask

  // A snoop copy from a slice waits with no snoop credit while requests go
  // out and their credits come back. The port stalls on the snoop class and
  // the copy leaves its ring unsent, without an event or a response.
  task automatic run_snoop_stall();
    hdr_t copy;
    longint arrived;
    int txn;

    give_credit(POOL_DED, CLS_REQ, 1);
    copy = make_hdr(OP_SNP_INV, 62, 50, 0);
    snp_msg[0].valid = 1'b1;
    snp_msg[0].cls = CLS_SNP;
    snp_msg[0].hdr = copy;
    step();
    snp_msg[0] = '0;
    arrived = cycle;

    txn = 200;
    while (!stalled && cycle < arrived + 300) begin
      partner_cycle(4'b0001, (cycle % 5 == 0) ? make_hdr(OP_RD_CUR, 3, txn++, 0) : '0, 3);
    end
    if (!stalled) fail("no stall on the snoop class");
    if (cycle - arrived > (TIMEOUT_TICKS + 1) * TICK_CYCLES + 4)
      fail($sformatf("stall %0d cycles after the copy arrived", cycle - arrived));
    if (cycle - arrived < TIMEOUT_TICKS * TICK_CYCLES)
      fail($sformatf("stall only %0d cycles after the copy arrived", cycle - arrived));
    if (tx_per_class[CLS_REQ] < 4)
      fail($sformatf("only %0d requests sent before the stall", tx_per_class[CLS_REQ]));
    if (tx_per_class[CLS_SNP] != 0) fail("snoop copy sent without credit");

    step(4 * STALL_SLOT_CYCLES);
    check_stall_event(CLS_SNP);
    if (snp_pops != 1) fail($sformatf("%0d snoop copies left the ring, expected 1", snp_pops));
    foreach (events[j]) if (events[j].hdr == copy) fail("discarded snoop copy logged");
    foreach (responses[j]) if (responses[j].hdr.txn_id == copy.txn_id) fail("discarded snoop copy answered");
    if (tx_per_class[CLS_SNP] != 0) fail("snoop copy on tx");
  endtask


  // Between the firing and the stall: a credit that names the class that
  // fired keeps the port going, and a credit of another class does not. The
  // due state is watched inside the egress only to time the credits.
  task automatic run_due();
    hdr_t first;
    hdr_t second;
    int found;

    first = make_hdr(OP_RD_SHARED, 1, 1, 0);
    send(first, 1);
    while (!dut.stall_due_q && cycle < 200) step();
    if (!dut.stall_due_q) fail("request timer never fired");
    give_credit(POOL_DED, CLS_REQ, 1);
    step(10);
    if (stalled) fail("stalled although a request credit came before the stall");
    if (tx_per_class[CLS_REQ] != 1) fail("request not sent after its credit");

    // The second request waits while responses and their credits flow
    give_credit(POOL_DED, CLS_RSP, 1);
    second = make_hdr(OP_RD_OWN, 2, 2, 0);
    send(second, 2);
    while (!dut.stall_due_q && cycle < 600) begin
      partner_cycle(4'b0100, (cycle % 4 == 0) ? make_hdr(OP_RSP_I, 7, int'(cycle), 0) : '0, 7);
    end
    if (!dut.stall_due_q) fail("request timer never fired again");
    partner_owed.push_back('{cls: CLS_RSP, vc: '0, pool: POOL_PROT});
    repeat (6) partner_cycle(4'b0100, '0, 7);
    if (!stalled) fail("a response credit stopped the request stall");
    step(4 * STALL_SLOT_CYCLES);
    found = 0;
    foreach (events[j]) if (events[j].hdr == '0 && events[j].etype == ERR_CRD_STALL) found++;
    if (found != 1) fail($sformatf("%0d stall events", found));
    found = 0;
    foreach (events[j])
      if (events[j].etype == ERR_CRD_STALL && events[j].hdr == '0 && events[j].cls == CLS_REQ)
        found++;
    if (found != 1) fail("stall event does not name the request class");
    found = 0;
    foreach (responses[j]) if (responses[j].hdr.txn_id == second.txn_id) found++;
    if (found != 1) fail($sformatf("second request answered %0d times", found));
  endtask

  // Fabric flits queued for the partner cycles of run_live, one a cycle,
  // kept within the egress buffer as the allocator would
  fab_meta_t fab_flits[$];
  logic [FLIT_W-1:0] fab_words[$];
  int fab_sent;

  task automatic queue_msg(hdr_t hdr, int src_port);
    for (int k = 0; k <= int'(hdr.len); k++) begin
      fab_meta_t meta;
      logic [FLIT_W-1:0] word;
      meta = '0;
      meta.valid = 1'b1;
      meta.src_port = PORT_W'(src_port);
      meta.dst_port = PORT_W'(PORT_ID);
      meta.cls = opcode_class(hdr.opcode);
      meta.head = k == 0;
      meta.last = k == int'(hdr.len);
      word = '0;
      if (k == 0) word[HDR_W-1:0] = hdr;
      else word = {(FLIT_W / 32) {32'(k)}};
      fab_flits.push_back(meta);
      fab_words.push_back(word);
    end
  endtask

  task automatic live_cycle(logic [NUM_CLASSES-1:0] answer);
    fab_meta = '0;
    fab_data = '0;
    if (fab_flits.size() != 0) begin
      fab_meta = fab_flits.pop_front();
      fab_data = fab_words.pop_front();
      fab_sent++;
    end
    tx_crd_valid = partner_owed.size() != 0;
    tx_crd = tx_crd_valid ? partner_owed.pop_front() : '0;
    step();
    if (tx_valid && answer[tx_side.cls]) begin
      partner_owed.push_back('{cls: tx_side.cls, vc: tx_side.vc, pool: tx_side.pool});
    end
    fab_meta = '0;
    tx_crd_valid = 1'b0;
  endtask

  // A partner that takes no request but sinks snoops, responses and data.
  // Once the request class has stalled, the other classes keep sending with
  // their credit while the requests are discarded in the slots among them.
  task automatic run_live();
    hdr_t offered[$];
    hdr_t requests[$];
    int txn;
    int found;
    int sent_before[NUM_CLASSES];

    fab_sent = 0;
    give_credit(POOL_DED, CLS_SNP, 1);
    give_credit(POOL_DED, CLS_RSP, 1);
    give_credit(POOL_DED, CLS_DAT, 1);
    give_credit(POOL_PROT, CLS_DAT, 8);
    requests.push_back(make_hdr(OP_RD_SHARED, 1, 1, 0));
    queue_msg(requests[0], 1);

    // Mixed traffic of the other classes until the request class stalls
    txn = 100;
    while (!dut.stall_q[CLS_REQ] && cycle < 400) begin
      if (fab_flits.size() == 0) begin
        case (txn % 3)
          0: offered.push_back(make_hdr(OP_SNP_INV, 5, txn, 0));
          1: offered.push_back(make_hdr(OP_RSP_I, 7, txn, 0));
          default: offered.push_back(make_hdr(OP_CMP_DATA, 6, txn, LINE));
        endcase
        queue_msg(offered[$], 4 + txn % 3);
        txn++;
      end
      live_cycle(4'b1110);
    end
    if (!dut.stall_q[CLS_REQ]) fail("no stall on the request class");
    if (dut.stall_q != 4'b0001) fail($sformatf("stalled classes %b, expected the request only", dut.stall_q));
    if (!stalled) fail("port not shown as stalled");
    foreach (sent_before[c]) sent_before[c] = tx_per_class[c];

    // Keep the other classes busy, with a request granted now and then
    for (int i = 0; i < 800; i++) begin
      if (fab_flits.size() == 0 && fab_sent - buf_credits < 48) begin
        if (txn % 10 == 0) begin
          requests.push_back(make_hdr(OP_RD_OWN, 2, txn, 0));
          queue_msg(requests[$], 2);
        end else begin
          case (txn % 3)
            0: offered.push_back(make_hdr(OP_SNP_INV, 5, txn, 0));
            1: offered.push_back(make_hdr(OP_RSP_I, 7, txn, 0));
            default: offered.push_back(make_hdr(OP_CMP_DATA, 6, txn, LINE));
          endcase
          queue_msg(offered[$], 4 + txn % 3);
        end
        txn++;
      end
      // A run of request credits, all but the first beyond the allotment,
      // so that overflow reports meet discard reports
      if (i >= 500 && i < 560) partner_owed.push_back('{cls: CLS_REQ, vc: '0, pool: POOL_DED});
      live_cycle(4'b1110);
      if (i == 400) begin
        if (egr_credit[0][CLS_REQ] != '0) fail("request credit published while stalled");
        if (egr_credit[0][CLS_RSP] == '0) fail("no response credit published");
      end
    end
    for (int i = 0; i < 600 && (fab_flits.size() != 0 || fab_sent != buf_credits); i++)
      live_cycle(4'b1110);
    repeat (4) live_cycle(4'b1110);

    if (tx_per_class[CLS_REQ] != 0) fail("request on tx");
    for (int c = 1; c < NUM_CLASSES; c++)
      if (tx_per_class[c] - sent_before[c] < 100)
        fail($sformatf("only %0d flits of class %0d after the stall", tx_per_class[c] - sent_before[c], c));
    foreach (offered[i]) begin
      found = 0;
      foreach (tx_headers[j]) if (same_msg(tx_headers[j], offered[i])) found++;
      if (found != 1) fail($sformatf("%s txn %0d sent %0d times", offered[i].opcode.name(),
                                     offered[i].txn_id, found));
    end
    if (requests.size() < 20) fail($sformatf("only %0d requests offered", requests.size()));
    foreach (requests[i]) begin
      found = 0;
      foreach (events[j])
        if (events[j].etype == ERR_CRD_STALL && events[j].hdr == requests[i] &&
            events[j].cls == CLS_REQ)
          found++;
      if (found != 1) fail($sformatf("request txn %0d logged %0d times", requests[i].txn_id, found));
      found = 0;
      foreach (responses[j]) begin
        if (responses[j].hdr.txn_id == requests[i].txn_id) begin
          found++;
          check_response(responses[j], requests[i], requests[i].src_id);
        end
      end
      if (found != 1)
        fail($sformatf("request txn %0d answered %0d times", requests[i].txn_id, found));
    end
    $display("%0d requests discarded, %0d messages of other classes sent, %0d %0d %0d flits after the stall",
             requests.size(), offered.size(), tx_per_class[1] - sent_before[1],
             tx_per_class[2] - sent_before[2], tx_per_class[3] - sent_before[3]);
    check_stall_event(CLS_REQ);
    found = 0;
    foreach (events[j]) if (events[j].etype == ERR_CRD_OVERFLOW) found++;
    if (found != 59) fail($sformatf("%0d overflow events, expected 59", found));
    if (events.size() != 1 + requests.size() + 59)
      fail($sformatf("%0d events, expected %0d", events.size(), 1 + requests.size() + 59));
  endtask

  // A partner that returns each credit a fixed time after its flit
  localparam int SLOW_RETURN = 40;
  crd_t slow_owed[$];
  longint slow_due[$];
  longint returned_at[$];

  task automatic slow_cycle();
    fab_meta = '0;
    fab_data = '0;
    if (fab_flits.size() != 0) begin
      fab_meta = fab_flits.pop_front();
      fab_data = fab_words.pop_front();
      fab_sent++;
    end
    tx_crd_valid = slow_due.size() != 0 && slow_due[0] <= cycle;
    tx_crd = '0;
    if (tx_crd_valid) begin
      tx_crd = slow_owed.pop_front();
      void'(slow_due.pop_front());
      if (tx_crd.pool != POOL_DED) returned_at.push_back(cycle);
    end
    step();
    if (tx_valid) begin
      slow_owed.push_back('{cls: tx_side.cls, vc: tx_side.vc, pool: tx_side.pool});
      slow_due.push_back(cycle + SLOW_RETURN);
    end
    fab_meta = '0;
    tx_crd_valid = 1'b0;
  endtask

  // Single-flit snoops and responses take each protected credit as it comes
  // back, while a data message waits for LINE + 1 of them. The hold must
  // let it go within the bound of the egress notes, and nothing stalls.
  task automatic run_hold();
    hdr_t offered[$];
    hdr_t data_msg;
    int txn;
    int found;
    longint data_at;
    longint sent_at;
    longint bound;
    int weights;

    // A timeout well past the gaps between returns, since credits come back
    // in bursts a return time apart
    csr.crd_timeout = 16'(16);
    fab_sent = 0;
    give_credit(POOL_PROT, CLS_RSP, 8);
    txn = 100;
    data_at = -1;
    sent_at = -1;
    for (int i = 0; i < 3000; i++) begin
      if (i == 300) begin
        data_msg = make_hdr(OP_CMP_DATA, 6, 1, LINE);
        queue_msg(data_msg, 6);
        data_at = cycle + LINE + 1;
      end else if (i < 2500 && fab_flits.size() == 0 && fab_sent - buf_credits < 48) begin
        if (txn % 2 == 0) offered.push_back(make_hdr(OP_SNP_INV, 5, txn, 0));
        else offered.push_back(make_hdr(OP_RSP_I, 7, txn, 0));
        queue_msg(offered[$], 4 + txn % 2);
        txn++;
      end
      slow_cycle();
      if (sent_at < 0 && data_at >= 0 && tx_headers.size() != 0 && same_msg(tx_headers[$], data_msg))
        sent_at = cycle;
      if (dut.stall_q != '0) fail($sformatf("classes %b stalled by a live partner", dut.stall_q));
    end

    // The bound of the interface specification (Credit hold) with one data
    // VC and no generated data: 8 returns to arm, 7 to gather room for the
    // longest message, then two rounds of the class weights and the
    // pipeline, (8 + 7) T + 2 W + 6
    weights = 0;
    for (int c = 0; c < NUM_CLASSES; c++)
      weights += csr.class_weight[c] == 0 ? 1 : int'(csr.class_weight[c]);
    found = 0;
    bound = -1;
    foreach (returned_at[i]) begin
      if (returned_at[i] >= data_at) begin
        found++;
        if (found == 15) bound = returned_at[i] + 2 * weights + 6;
      end
    end
    if (sent_at < 0) fail($sformatf("data message not sent in %0d cycles", cycle - data_at));
    else if (bound < 0 || sent_at > bound)
      fail($sformatf("data message sent %0d cycles after it arrived, bound cycle %0d", sent_at - data_at, bound));
    else
      $display("data message sent %0d cycles after it arrived, %0d cycles inside the bound",
               sent_at - data_at, bound - sent_at);
    if (tx_per_class[CLS_SNP] + tx_per_class[CLS_RSP] < 200)
      fail($sformatf("only %0d snoop and response flits sent", tx_per_class[CLS_SNP] + tx_per_class[CLS_RSP]));
    foreach (offered[i]) begin
      found = 0;
      foreach (tx_headers[j]) if (same_msg(tx_headers[j], offered[i])) found++;
      if (found != 1) fail($sformatf("%s txn %0d sent %0d times", offered[i].opcode.name(),
                                     offered[i].txn_id, found));
    end
    found = 0;
    foreach (departed[j]) if (same_msg(departed[j], data_msg)) found++;
    if (found != 1) fail($sformatf("data message departed %0d times", found));
    if (events.size() != 0) fail($sformatf("%0d error events", events.size()));
  endtask

  // A slice's DATA_ERR (tracker timeout, from ID 62) to a requester whose
  // data credit has run out, and a data message of the same read from its
  // home queued behind it for the same port. The DATA_ERR must leave first
  // once credit comes back (coherence specification, Timeouts), also when
  // credit covers both at once and when two slices' DATA_ERRs wait.
  function automatic hdr_t slice_err(int txn);
    hdr_t hdr;
    hdr = make_hdr(OP_DATA_ERR, 62, txn, LINE);
    hdr.dst_id = NODE_W'(9);
    hdr.orig_id = '0;
    hdr.status = ST_TIMEOUT;
    return hdr;
  endfunction

  task automatic push_slice(int slice, hdr_t hdr);
    if (!rsp_ready[slice]) fail($sformatf("slice %0d queue not ready", slice));
    rsp_msg[slice].valid = 1'b1;
    rsp_msg[slice].cls = opcode_class(hdr.opcode);
    rsp_msg[slice].hdr = hdr;
    step();
    rsp_msg[slice] = '0;
  endtask

  task automatic check_order(hdr_t want[$], int first);
    if (tx_headers.size() != first + want.size()) begin
      fail($sformatf("%0d messages on tx, expected %0d", tx_headers.size() - first, want.size()));
    end else begin
      foreach (want[i]) begin
        if (!same_msg(tx_headers[first+i], want[i]))
          fail($sformatf("message %0d on tx is %s txn %0d, expected %s txn %0d", i,
                         tx_headers[first+i].opcode.name(), tx_headers[first+i].txn_id,
                         want[i].opcode.name(), want[i].txn_id));
      end
    end
  endtask

  task automatic run_err_first();
    hdr_t error;
    hdr_t late;
    hdr_t want[$];
    int first;

    // Credit for the two messages comes back in one burst
    error = slice_err(21);
    late = make_hdr(OP_CMP_DATA, 6, 21, LINE);
    late.dst_id = NODE_W'(9);
    push_slice(0, error);
    step(3);
    send(late, 6);
    step(10);
    if (tx_headers.size() != 0) fail("message on tx without credit");
    give_credit(POOL_DED, CLS_DAT, 1);
    give_credit(POOL_PROT, CLS_DAT, 2 * LINE + 1);
    step(20);
    want = '{error, late};
    check_order(want, 0);

    // Two slices' DATA_ERRs, credit for one message at a time
    first = tx_headers.size();
    want = '{slice_err(22), slice_err(23), make_hdr(OP_CMP_DATA, 6, 22, LINE)};
    push_slice(1, want[0]);
    push_slice(2, want[1]);
    step(2);
    send(want[2], 6);
    step(10);
    for (int i = 0; i < 3; i++) begin
      give_credit(POOL_PROT, CLS_DAT, LINE + 1);
      step(10);
    end
    check_order(want, first);

    if (departed.size() != 5) fail($sformatf("%0d departures, expected 5", departed.size()));
    if (buf_credits != 2 * (LINE + 1)) fail($sformatf("%0d buffer credits", buf_credits));
    if (events.size() != 0) fail($sformatf("%0d error events", events.size()));
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "egr8_stall";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    errors = 0;
    cycle = 0;
    tx_flits = 0;
    foreach (tx_rem[c]) tx_rem[c] = 0;
    buf_credits = 0;
    snp_pops = 0;
    foreach (tx_per_class[c]) tx_per_class[c] = 0;
    rst_n = 1'b0;
    link_up = 1'b0;
    fab_meta = '0;
    fab_data = '0;
    tx_crd_valid = 1'b0;
    tx_crd = '0;
    csr = CSR_CTRL_RESET;
    csr.crd_timeout = 16'(TIMEOUT_TICKS);
    turn_msg = '0;
    stall_rsp_in = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      snp_msg[s] = '0;
      snp_cancel[s] = '0;
      rsp_msg[s] = '0;
    end
    step(3);
    rst_n = 1'b1;
    step(2);
    step();
    link_up = 1'b1;
    step(2);

    case (test_name)
      "egr8_class": run_class_stall();
      "egr8_snoop": run_snoop_stall();
      "egr8_due": run_due();
      "egr8_live": run_live();
      "egr8_hold": run_hold();
      "egr8_err_first": run_err_first();
      default: run_stall();
    endcase

    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s", test_name);
    $finish;
  end

  initial begin
    #2000000;
    $display("ERROR watchdog");
    $display("TEST FAILED %s", test_name);
    $finish;
  end

endmodule
