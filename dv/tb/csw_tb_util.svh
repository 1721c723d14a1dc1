// Random numbers, build settings, messages and the error log

// xorshift generator, so a seed gives the same run in every simulator
class csw_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = seed ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    repeat (4) void'(next());
  endfunction

  function bit [31:0] next();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state[63:32];
  endfunction

  function int unsigned below(int unsigned n);
    if (n == 0) return 0;
    return next() % n;
  endfunction

  function int range(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'(below(hi - lo + 1));
  endfunction

  function bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function flit_t bits();
    flit_t value;
    for (int i = 0; i < TB_FLIT_W / 32; i++) value[i*32+:32] = next();
    return value;
  endfunction
endclass

class csw_cfg;
  int num_ports;
  int vcs_per_class;
  int num_vcs;
  int flit_w;
  int line_flits;
  int sf_entries;
  int num_agents;
  int fabric;
  bit filter_present;
  int prot_credits;
  int gen_credits;
  string name;

  function new(int ports, int vcs, int width, int fabric_kind, int entries, int agents);
    num_ports      = ports;
    vcs_per_class  = vcs;
    num_vcs        = NUM_CLASSES * vcs;
    flit_w         = width;
    line_flits     = LINE_BITS / width;
    fabric         = fabric_kind;
    sf_entries     = entries;
    num_agents     = agents;
    // The testbench top sets this from the build
    filter_present = 1'b0;
    prot_credits   = PROT_CREDITS;
    gen_credits    = IBUF_DEPTH - num_vcs - PROT_CREDITS;
    name           = $sformatf("P%0d_V%0d_W%0d", ports, vcs, width);
  endfunction

  function int gvc(int cls, int vc);
    return cls * vcs_per_class + vc;
  endfunction

  function int allot(pool_e pool);
    case (pool)
      POOL_DED:  return num_vcs;
      POOL_PROT: return prot_credits;
      default:   return gen_credits;
    endcase
  endfunction

  function flit_t flit_mask();
    flit_t mask = '0;
    for (int i = 0; i < flit_w; i++) mask[i] = 1'b1;
    return mask;
  endfunction

  function logic [MAX_AGENTS-1:0] all_agents();
    logic [MAX_AGENTS-1:0] mask = '0;
    for (int i = 0; i < num_agents && i < MAX_AGENTS; i++) mask[i] = 1'b1;
    return mask;
  endfunction
endclass

// Opcode table of the specification
function automatic bit op_known(int op);
  case (op)
    0, 1, 2, 3, 8, 9, 10, 11, 16, 17, 18, 19, 20, 21, 22, 24, 25, 26, 27, 28, 29: return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic int op_class(int op);
  return (op >> 3) & 3;
endfunction

function automatic string op_name(int op);
  opcode_e code = opcode_e'(op);
  if (!op_known(op)) return $sformatf("OP%0d", op);
  return code.name();
endfunction

function automatic string hdr_str(hdr_t hdr);
  return $sformatf("%s dst=%0d src=%0d txn=%0h addr=%0h len=%0d ord=%0d dom=%0d psn=%0d st=%0d orig=%0d mask=%0h gr=%0d mc=%0d rsvd=%0h",
                   op_name(hdr.opcode), hdr.dst_id, hdr.src_id, hdr.txn_id, hdr.addr, hdr.len,
                   hdr.ordered, hdr.domain, hdr.poison, hdr.status, hdr.orig_id, hdr.agent_mask,
                   hdr.granted, hdr.mcast, hdr.rsvd);
endfunction

typedef class csw_group;

// One message as a sender presents it, flit by flit
class csw_msg;
  static int next_tag = 1;

  int    tag;
  hdr_t  hdr;
  flit_t flit[$];
  cls_e  side_cls;
  int    vc;
  int    last_at;
  int    nocredit_at;
  pool_e nocredit_pool;
  int    src_port;
  int    gap;
  // Flits after the header wait at the sender while this is set
  bit    hold_payload;

  // Progress at the sender
  int     sent;
  longint hdr_cycle;
  longint tail_cycle;
  bit     refused;
  csw_group grp;

  function new();
    tag = next_tag;
    next_tag++;
    nocredit_at = -1;
    vc = -1;
    hdr_cycle = -1;
    tail_cycle = -1;
  endfunction

  function int gvc(csw_cfg cfg);
    return cfg.gvc(side_cls, vc);
  endfunction

  function bit ordered_class();
    return side_cls == CLS_REQ || side_cls == CLS_DAT;
  endfunction

  // Build the flits from the header: tag, random upper bits, payload
  function void build(csw_cfg cfg, csw_rng rng);
    flit_t first;
    flit_t mask = cfg.flit_mask();
    flit.delete();
    first = rng.bits() & mask;
    first[HDR_W-1:0] = hdr;
    first[TAG_LSB+:32] = tag;
    first[TAG_LSB+32+:16] = TAG_MARK ^ tag[15:0];
    flit.push_back(first);
    for (int i = 0; i < hdr.len; i++) flit.push_back(rng.bits() & mask);
    last_at = flit.size() - 1;
  endfunction
endclass

function automatic int flit_tag(flit_t value);
  if (value[TAG_LSB+32+:16] != (TAG_MARK ^ value[TAG_LSB+:16])) return 0;
  return int'(value[TAG_LSB+:32]);
endfunction

// Error log of the testbench
class csw_log;
  static int     errors;
  static int     max_print = 40;
  static longint cycle;

  static function void error(string text);
    errors++;
    if (errors <= max_print) $display("TB_ERROR cycle %0d: %s", cycle, text);
    else if (errors == max_print + 1) $display("TB_ERROR further errors not printed");
  endfunction

  static function void note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction
endclass
