// Behavioral models of the devices on the links

typedef logic [LINE_BITS-1:0] line_t;

class csw_device;
  csw_env env;
  string  name;
  int     node;
  int     ports[$];
  bit     active;
  int     issue_pct;
  int     max_outstanding;
  int     outstanding;
  int     next_txn;
  int     sent;
  int     received;
  int     bad;

  // Set once the coherence slices are built; snoops then go through ID 63
  static bit coherent_flows;

  function new(csw_env e, string n, int node_id, int port_list[$]);
    env = e;
    name = n;
    node = node_id;
    foreach (port_list[i]) ports.push_back(port_list[i]);
    issue_pct = 20;
    max_outstanding = 4;
  endfunction

  virtual function void tick(longint cycle);
  endfunction

  virtual function void receive(int port, side_t side, flit_t flit[$]);
  endfunction

  virtual function void on_reset();
    outstanding = 0;
  endfunction

  function void complain(string text);
    bad++;
    csw_log::error($sformatf("%s: %s", name, text));
  endfunction

  // Header with the protocol fields only
  function csw_msg protocol_msg(opcode_e op, int dst, logic [ADDR_W-1:0] addr, int txn,
                                int orig, grant_e granted, line_t data);
    csw_msg m = env.make_msg(op, dst);
    m.hdr.src_id = node;
    m.hdr.txn_id = txn;
    m.hdr.addr = addr;
    m.hdr.len = (op_class(op) == CLS_DAT) ? env.cfg.line_flits : 0;
    m.hdr.ordered = 1'b0;
    m.hdr.domain = '0;
    m.hdr.poison = 1'b0;
    m.hdr.status = ST_OK;
    m.hdr.orig_id = orig;
    m.hdr.agent_mask = '0;
    m.hdr.granted = granted;
    m.hdr.mcast = 1'b0;
    m.hdr.rsvd = '0;
    env.rebuild(m);
    for (int i = 0; i < m.hdr.len; i++) m.flit[i+1] = line_flit(data, i);
    return m;
  endfunction

  function flit_t line_flit(line_t data, int index);
    flit_t value = '0;
    for (int b = 0; b < env.cfg.flit_w; b++) value[b] = data[index*env.cfg.flit_w+b];
    return value;
  endfunction

  function line_t flits_line(flit_t flit[$]);
    line_t value = '0;
    for (int i = 1; i < flit.size() && i <= env.cfg.line_flits; i++) begin
      for (int b = 0; b < env.cfg.flit_w; b++) value[(i-1)*env.cfg.flit_w+b] = flit[i][b];
    end
    return value;
  endfunction

  function line_t random_line();
    line_t value;
    flit_t bits = env.rng.bits();
    value = bits[LINE_BITS-1:0];
    return value;
  endfunction

  function void send(csw_msg m, int port = -1);
    if (port < 0) port = ports[env.rng.below(ports.size())];
    env.port[port].send(m);
    sent++;
  endfunction
endclass

// Caching agent with a small cache of MESI lines
class csw_caching_agent extends csw_device;
  typedef enum int {
    LINE_I,
    LINE_S,
    LINE_E,
    LINE_M
  } mesi_e;

  localparam int LINES = 8;

  logic [ADDR_W-1:0] line_addr[LINES];
  mesi_e             state[LINES];
  line_t             data[LINES];
  bit                busy[LINES];
  line_t             mem_value[LINES];
  bit                mem_known[LINES];
  int                txn_line[int];
  int                homes[$];

  function new(csw_env e, string n, int node_id, int port_list[$], int home_ids[$]);
    super.new(e, n, node_id, port_list);
    foreach (home_ids[i]) homes.push_back(home_ids[i]);
    // Lines of one agent are its own until the coherent flows run
    for (int i = 0; i < LINES; i++) begin
      line_addr[i] = {8'(node_id), 16'h00C5, 16'(i)};
      state[i] = LINE_I;
    end
  endfunction

  function int home_of(logic [ADDR_W-1:0] addr);
    int count = homes.size();
    int index = int'(addr[3:0]) % count;
    return homes[index];
  endfunction

  virtual function void on_reset();
    super.on_reset();
    for (int i = 0; i < LINES; i++) begin
      state[i] = LINE_I;
      busy[i] = 1'b0;
      mem_known[i] = 1'b0;
    end
    txn_line.delete();
  endfunction

  virtual function void tick(longint cycle);
    int     i;
    csw_msg m;
    int     txn;
    if (!active || outstanding >= max_outstanding || !env.rng.chance(issue_pct)) return;
    i = env.rng.below(LINES);
    if (busy[i]) return;
    txn = next_txn;
    next_txn = (next_txn + 1) % 4096;
    case (state[i])
      LINE_I: begin
        opcode_e op;
        case (env.rng.below(3))
          0:       op = OP_RD_SHARED;
          1:       op = OP_RD_OWN;
          default: op = OP_RD_CUR;
        endcase
        m = protocol_msg(op, home_of(line_addr[i]), line_addr[i], txn, node, GR_I, '0);
      end
      LINE_E: begin
        // Silent upgrade on a store
        if (env.rng.chance(50)) begin
          state[i] = LINE_M;
          data[i] = random_line();
          return;
        end
        m = protocol_msg(OP_CLEAN_EVICT, home_of(line_addr[i]), line_addr[i], txn, node, GR_I,
                         '0);
      end
      LINE_S: begin
        m = protocol_msg(OP_CLEAN_EVICT, home_of(line_addr[i]), line_addr[i], txn, node, GR_I,
                         '0);
      end
      default: begin
        m = protocol_msg(OP_WRITE_BACK, home_of(line_addr[i]), line_addr[i], txn, node, GR_I,
                         data[i]);
        mem_value[i] = data[i];
        mem_known[i] = 1'b1;
      end
    endcase
    busy[i] = 1'b1;
    txn_line[txn] = i;
    outstanding++;
    send(m);
  endfunction

  virtual function void receive(int port, side_t side, flit_t flit[$]);
    hdr_t h = flit[0][HDR_W-1:0];
    int   i;
    received++;
    if (h.opcode inside {OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR, OP_BI_SNP}) begin
      snoop(port, h);
      return;
    end
    if (!txn_line.exists(int'(h.txn_id))) return;
    i = txn_line[int'(h.txn_id)];
    txn_line.delete(int'(h.txn_id));
    busy[i] = 1'b0;
    outstanding--;
    case (h.opcode)
      OP_CMP_DATA: begin
        line_t value = flits_line(flit);
        if (mem_known[i] && value != mem_value[i]) begin
          complain($sformatf("read of line %0h returned data other than last written", line_addr[i]));
        end
        mem_value[i] = value;
        mem_known[i] = 1'b1;
        case (h.granted)
          GR_S:    state[i] = LINE_S;
          GR_E:    state[i] = LINE_E;
          GR_M:    state[i] = LINE_M;
          default: state[i] = LINE_I;
        endcase
        data[i] = value;
      end
      OP_CMP: state[i] = LINE_I;
      default: state[i] = LINE_I;
    endcase
  endfunction

  // Snoop answer from the line state
  function void snoop(int port, hdr_t h);
    int      i = -1;
    opcode_e op;
    line_t   value = '0;
    for (int l = 0; l < LINES; l++) if (line_addr[l] == h.addr) i = l;
    if (i < 0 || state[i] == LINE_I) begin
      op = (h.opcode == OP_BI_SNP) ? OP_BI_RSP : OP_RSP_I;
    end else if (h.opcode == OP_BI_SNP || h.opcode == OP_SNP_INV) begin
      op = (state[i] == LINE_M && h.opcode != OP_BI_SNP) ? OP_RSP_I_DATA :
           ((h.opcode == OP_BI_SNP) ? OP_BI_RSP : OP_RSP_I);
      value = data[i];
      state[i] = LINE_I;
    end else if (h.opcode == OP_SNP_SHARED) begin
      op = (state[i] == LINE_M) ? OP_RSP_S_DATA : OP_RSP_S;
      value = data[i];
      state[i] = LINE_S;
    end else begin
      op = (state[i] == LINE_M) ? OP_RSP_S_DATA : OP_RSP_S;
      value = data[i];
    end
    send(protocol_msg(op, (op == OP_BI_RSP) ? NODE_SWITCH : h.src_id, h.addr, h.txn_id,
                      h.orig_id, GR_I, value), port);
  endfunction
endclass

// Home agent on a memory chiplet
class csw_home_agent extends csw_device;
  line_t mem[logic [ADDR_W-1:0]];

  function new(csw_env e, string n, int node_id, int port_list[$]);
    super.new(e, n, node_id, port_list);
  endfunction

  virtual function void on_reset();
    super.on_reset();
  endfunction

  function line_t read_line(logic [ADDR_W-1:0] addr);
    if (!mem.exists(addr)) mem[addr] = random_line();
    return mem[addr];
  endfunction

  virtual function void receive(int port, side_t side, flit_t flit[$]);
    hdr_t h = flit[0][HDR_W-1:0];
    received++;
    if (!active) return;
    // With coherent flows a read first snoops through the broadcast ID and
    // completes once the responses are in. Until the slices are built the
    // home completes at once, which is correct for lines owned by one agent.
    case (h.opcode)
      OP_RD_SHARED: send(protocol_msg(OP_CMP_DATA, h.src_id, h.addr, h.txn_id, h.src_id, GR_E,
                                      read_line(h.addr)), port);
      OP_RD_OWN:    send(protocol_msg(OP_CMP_DATA, h.src_id, h.addr, h.txn_id, h.src_id, GR_E,
                                      read_line(h.addr)), port);
      OP_RD_CUR:    send(protocol_msg(OP_CMP_DATA, h.src_id, h.addr, h.txn_id, h.src_id, GR_I,
                                      read_line(h.addr)), port);
      OP_CLEAN_EVICT: send(protocol_msg(OP_CMP, h.src_id, h.addr, h.txn_id, h.src_id, GR_I, '0),
                           port);
      OP_WRITE_BACK: begin
        mem[h.addr] = flits_line(flit);
        send(protocol_msg(OP_CMP, h.src_id, h.addr, h.txn_id, h.src_id, GR_I, '0), port);
      end
      OP_WR_POSTED: mem[h.addr] = flits_line(flit);
      default: ;
    endcase
  endfunction
endclass

// I/O agent: ordered posted writes and non-caching reads
class csw_io_agent extends csw_device;
  int    homes[$];
  line_t written[logic [ADDR_W-1:0]];
  int    txn_busy[int];

  function new(csw_env e, string n, int node_id, int port_list[$], int home_ids[$]);
    super.new(e, n, node_id, port_list);
    foreach (home_ids[i]) homes.push_back(home_ids[i]);
  endfunction

  virtual function void on_reset();
    super.on_reset();
    txn_busy.delete();
  endfunction

  virtual function void tick(longint cycle);
    logic [ADDR_W-1:0] addr;
    int                home;
    csw_msg            m;
    if (!active || !env.rng.chance(issue_pct)) return;
    addr = {8'(node), 16'h010C, 16'(env.rng.below(16))};
    home = homes[env.rng.below(homes.size())];
    if (env.rng.chance(70)) begin
      line_t value = random_line();
      m = protocol_msg(OP_WR_POSTED, home, addr, next_txn, node, GR_I, value);
      // Posted writes of one stream share a domain and a VC
      m.hdr.ordered = 1'b1;
      m.hdr.domain = home % 4;
      m.flit[0][HDR_W-1:0] = m.hdr;
      send(m, ports[0]);
    end else begin
      if (outstanding >= max_outstanding) return;
      m = protocol_msg(OP_RD_CUR, home, addr, next_txn, node, GR_I, '0);
      txn_busy[next_txn] = 1;
      outstanding++;
      send(m);
    end
    next_txn = (next_txn + 1) % 4096;
  endfunction

  virtual function void receive(int port, side_t side, flit_t flit[$]);
    hdr_t h = flit[0][HDR_W-1:0];
    received++;
    if (txn_busy.exists(int'(h.txn_id))) begin
      txn_busy.delete(int'(h.txn_id));
      outstanding--;
    end
  endfunction
endclass
