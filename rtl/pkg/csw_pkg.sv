// Shared types, limits and encodings of the switch
package csw_pkg;

  // Limits of the parameter range
  localparam int unsigned MAX_PORTS = 32;
  localparam int unsigned PORT_W = 5;
  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLS_W = 2;
  localparam int unsigned MAX_VCS_PER_CLASS = 4;
  localparam int unsigned VC_W = 2;
  localparam int unsigned MAX_VCS = NUM_CLASSES * MAX_VCS_PER_CLASS;
  localparam int unsigned GVC_W = CLS_W + VC_W;
  localparam int unsigned MAX_AGENTS = 32;
  localparam int unsigned NUM_SLICES = 4;
  localparam int unsigned SLICE_W = 2;

  // Header fields
  localparam int unsigned HDR_W = 128;
  localparam int unsigned OPCODE_W = 5;
  localparam int unsigned NODE_W = 6;
  localparam int unsigned TXN_W = 12;
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LEN_W = 3;
  localparam int unsigned DOMAIN_W = 4;
  localparam int unsigned STATUS_W = 2;
  localparam int unsigned GRANT_W = 2;
  localparam int unsigned MAX_PAYLOAD_FLITS = 4;
  localparam int unsigned MAX_MSG_FLITS = MAX_PAYLOAD_FLITS + 1;
  localparam int unsigned LINE_BITS = 512;

  // Reserved node IDs
  localparam logic [NODE_W-1:0] NODE_SWITCH = 6'd62;
  localparam logic [NODE_W-1:0] NODE_BCAST = 6'd63;
  localparam int unsigned NUM_NODES = 64;

  // Buffers and credits
  localparam int unsigned IBUF_DEPTH = 64;
  localparam int unsigned IBUF_PTR_W = 6;
  localparam int unsigned PROT_CREDITS = 32;
  localparam int unsigned EBUF_DEPTH = 64;
  localparam int unsigned EBUF_PTR_W = 6;
  // Class weights of CLASS_WEIGHT, in flits per round
  localparam int unsigned CLASS_WEIGHT_W = 8;
  typedef logic [NUM_CLASSES-1:0][CLASS_WEIGHT_W-1:0] class_weight_t;

  // Multistage fabric: paths from an input element, one per element output
  localparam int unsigned NUM_PATHS = 8;
  localparam int unsigned PATH_W = 3;
  localparam int unsigned MAX_MIDDLE = 4;

  // Route table
  localparam int unsigned ROUTE_ENTRIES = 64;
  localparam int unsigned ROUTE_CANDS = 4;

  // Ordering tracker: entries 0 to 3 hold request domains, 4 to 7 data domains
  localparam int unsigned ORDER_PER_CLASS = 4;
  localparam int unsigned ORDER_ENTRIES = 2 * ORDER_PER_CLASS;
  localparam int unsigned ORDER_IDX_W = 3;

  // Timers count in ticks of this many cycles
  localparam int unsigned TICK_CYCLES = 16;

  typedef enum logic [CLS_W-1:0] {
    CLS_REQ = 2'd0,
    CLS_SNP = 2'd1,
    CLS_RSP = 2'd2,
    CLS_DAT = 2'd3
  } cls_e;

  typedef enum logic [1:0] {
    POOL_DED  = 2'd0,
    POOL_PROT = 2'd1,
    POOL_GEN  = 2'd2
  } pool_e;

  typedef enum logic [OPCODE_W-1:0] {
    // request class
    OP_RD_SHARED   = 5'd0,
    OP_RD_OWN      = 5'd1,
    OP_RD_CUR      = 5'd2,
    OP_CLEAN_EVICT = 5'd3,
    // snoop class
    OP_SNP_SHARED  = 5'd8,
    OP_SNP_INV     = 5'd9,
    OP_SNP_CUR     = 5'd10,
    OP_BI_SNP      = 5'd11,
    // response class
    OP_RSP_I       = 5'd16,
    OP_RSP_S       = 5'd17,
    OP_RSP_FLT     = 5'd18,
    OP_CMP         = 5'd19,
    OP_BI_RSP      = 5'd20,
    OP_RSP_ERR     = 5'd21,
    OP_CMP_ERR     = 5'd22,
    // data class
    OP_RSP_I_DATA  = 5'd24,
    OP_RSP_S_DATA  = 5'd25,
    OP_CMP_DATA    = 5'd26,
    OP_WRITE_BACK  = 5'd27,
    OP_WR_POSTED   = 5'd28,
    OP_DATA_ERR    = 5'd29
  } opcode_e;

  typedef enum logic [STATUS_W-1:0] {
    ST_OK          = 2'd0,
    ST_UNROUTABLE  = 2'd1,
    ST_POISON      = 2'd2,
    ST_TIMEOUT     = 2'd3
  } status_e;

  typedef enum logic [GRANT_W-1:0] {
    GR_I = 2'd0,
    GR_S = 2'd1,
    GR_E = 2'd2,
    GR_M = 2'd3
  } grant_e;

  // Header in the low HDR_W bits of a message's first flit
  typedef struct packed {
    logic [6:0]            rsvd;
    logic                  mcast;
    grant_e                granted;
    logic [MAX_AGENTS-1:0] agent_mask;
    logic [NODE_W-1:0]     orig_id;
    status_e               status;
    logic                  poison;
    logic [DOMAIN_W-1:0]   domain;
    logic                  ordered;
    logic [LEN_W-1:0]      len;
    logic [ADDR_W-1:0]     addr;
    logic [TXN_W-1:0]      txn_id;
    logic [NODE_W-1:0]     src_id;
    logic [NODE_W-1:0]     dst_id;
    opcode_e               opcode;
  } hdr_t;

  // Link sideband, sent with every flit
  typedef struct packed {
    cls_e             cls;
    logic [VC_W-1:0]  vc;
    logic             last;
    pool_e            pool;
  } side_t;

  // Link credit return, one per cycle at most
  typedef struct packed {
    cls_e             cls;
    logic [VC_W-1:0]  vc;
    pool_e            pool;
  } crd_t;

  // Route table entry
  typedef struct packed {
    logic [ROUTE_CANDS-1:0]             valid;
    logic [ROUTE_CANDS-1:0][PORT_W-1:0] cand;
  } route_entry_t;

  // One VOQ head offered to an allocator
  typedef struct packed {
    logic              valid;
    logic              aged;
    logic              ordered;
    logic [VC_W-1:0]   vc;
    logic [LEN_W-1:0]  len;
    // Middle path pinned by the head's ordering domain (multistage only)
    logic              pinned;
    logic [PATH_W-1:0] path;
    // Second message of the queue, which a registered grant takes in place
    // of the head it named in the cycle before
    logic              next_valid;
    logic              next_ordered;
    logic [VC_W-1:0]   next_vc;
    logic [LEN_W-1:0]  next_len;
    // Pin of the second's domain (multistage only). A second in the head's
    // own domain (next_same) takes the path of the head's grant instead,
    // because the tracker learns of that pin only when the grant arrives.
    logic              next_pinned;
    logic [PATH_W-1:0] next_path;
    logic              next_same;
  } alloc_req_t;

  // Room at an output for a head: any VC of its class with room, or for an
  // ordered head its own VC. VC flags past the build's count are zero.
  function automatic logic head_room(logic ordered, logic [VC_W-1:0] vc, logic any_room,
                                     logic [MAX_VCS_PER_CLASS-1:0] vc_room);
    return ordered ? vc_room[vc] : any_room;
  endfunction

  // Grant back to the input that offered the head
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    cls_e              cls;
    logic [VC_W-1:0]   vc;
    // Path the first stage took (zero in the flat fabric)
    logic [PATH_W-1:0] path;
    // Registered grant only: no earlier message of this input or output has
    // a flit in this cycle, so the head flit may leave now if it is already
    // read (Switch allocator and flat crossbar, The grant)
    logic              fast;
  } alloc_gnt_t;

  // Flit metadata on the fabric, beside the flit data
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] src_port;
    logic [PORT_W-1:0] dst_port;
    cls_e              cls;
    logic [VC_W-1:0]   vc;
    logic              head;
    logic              last;
  } fab_meta_t;

  // Buffer credit from an egress back to its allocator
  typedef struct packed {
    logic             valid;
    cls_e             cls;
    logic [VC_W-1:0]  vc;
  } buf_crd_t;

  // Error report to error containment
  typedef enum logic [3:0] {
    ERR_UNROUTABLE   = 4'd0,
    ERR_POISON       = 4'd1,
    ERR_HEAD_TIMEOUT = 4'd2,
    ERR_NO_CREDIT    = 4'd3,
    ERR_MALFORMED    = 4'd4,
    ERR_CRD_OVERFLOW = 4'd5,
    ERR_SF_CORR      = 4'd6,
    ERR_SF_UNCORR    = 4'd7,
    ERR_TRK_TIMEOUT  = 4'd8,
    ERR_CRD_STALL    = 4'd9
  } err_e;
  localparam int unsigned NUM_ERR_TYPES = 10;

  typedef struct packed {
    logic              valid;
    err_e              etype;
    logic [PORT_W-1:0] port;
    hdr_t              hdr;
    // Credit stall: the class whose timer fired, or of the discarded message
    cls_e              cls;
  } err_evt_t;

  // Generated single-header message for an egress (payload, if any, is zero)
  typedef struct packed {
    logic valid;
    cls_e cls;
    hdr_t hdr;
  } gen_msg_t;

  // Departure of a tail on tx, for ordering trackers and slices
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] src_port;
    logic [PORT_W-1:0] egr_port;
    hdr_t              hdr;
  } depart_t;

  // Error response for a message that a stalled tx port discarded, on its
  // way to the egress of the port the message arrived on
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    cls_e              cls;
    hdr_t              hdr;
  } stall_rsp_t;

  // Discard slots of stalled tx ports, one every this many cycles
  localparam int unsigned STALL_SLOT_CYCLES = 8;

  // Coherence operations from the ports to a slice
  typedef enum logic [2:0] {
    COP_LOOKUP     = 3'd0,
    COP_SNOOP      = 3'd1,
    COP_COUNT      = 3'd2,
    COP_COMPLETE   = 3'd3,
    COP_EVICT_DONE = 3'd4,
    COP_BI_RSP     = 3'd5
  } cop_e;

  typedef struct packed {
    logic                  valid;
    cop_e                  kind;
    logic [PORT_W-1:0]     port;
    logic [IBUF_PTR_W-1:0] slot;
    logic                  gen;
    hdr_t                  hdr;
  } coh_op_t;

  // Slice verdict on a held message: forward it, or drop a late answer
  typedef struct packed {
    logic                  valid;
    logic                  drop;
    logic [IBUF_PTR_W-1:0] slot;
    logic                  gen;
  } coh_rel_t;

  // Control and status between registers and units
  typedef struct packed {
    logic [NUM_CLASSES-1:0][7:0] class_weight;
    logic [7:0]                  age_limit;
    logic [15:0]                 head_timeout;
    logic [15:0]                 trk_timeout;
    logic [15:0]                 crd_timeout;
  } csr_ctrl_t;

  localparam csr_ctrl_t CSR_CTRL_RESET = '{
      class_weight: {NUM_CLASSES{8'h04}},
      age_limit: 8'h10,
      head_timeout: 16'h1000,
      trk_timeout: 16'h1000,
      crd_timeout: 16'h1000
  };

  // Register map, byte offsets
  localparam logic [15:0] REG_ID           = 16'h0000;
  localparam logic [15:0] REG_BUILD0       = 16'h0004;
  localparam logic [15:0] REG_BUILD1       = 16'h0008;
  localparam logic [15:0] REG_CLASS_WEIGHT = 16'h0020;
  localparam logic [15:0] REG_AGE_LIMIT    = 16'h0024;
  localparam logic [15:0] REG_HEAD_TIMEOUT = 16'h0028;
  localparam logic [15:0] REG_TRK_TIMEOUT  = 16'h002C;
  localparam logic [15:0] REG_CRD_TIMEOUT  = 16'h0034;
  localparam logic [15:0] REG_CRD_STALLED  = 16'h0038;
  localparam logic [15:0] REG_ERR_STATUS   = 16'h0040;
  localparam logic [15:0] REG_ERR_IRQ_EN   = 16'h0044;
  localparam logic [15:0] REG_ERR_CAP_INFO = 16'h0048;
  localparam logic [15:0] REG_ERR_CAP_HDR  = 16'h0050;
  localparam logic [15:0] REG_ERR_COUNT    = 16'h0080;
  localparam logic [15:0] REG_ROUTE        = 16'h0100;
  localparam logic [15:0] REG_AGENT        = 16'h0200;
  localparam logic [15:0] REG_SF_BASE      = 16'h0300;
  localparam logic [15:0] REG_SF_CTRL      = 16'h0300;
  localparam logic [15:0] REG_SF_STATUS    = 16'h0304;
  localparam logic [15:0] REG_FENCE_BASE   = 16'h0340;
  localparam logic [15:0] REG_PORT_COUNT   = 16'h0400;

  localparam logic [31:0] CSW_ID_VALUE = 32'h4353_5701;

  // Helpers on constants only
  function automatic int unsigned line_flits(int unsigned flit_w);
    return LINE_BITS / flit_w;
  endfunction

  function automatic cls_e opcode_class(opcode_e op);
    return cls_e'(op[4:3]);
  endfunction

  // ------------------------------------------------------------------
  // Coherence slice

  // Tracker and pending table sizes
  localparam int unsigned TRK_ENTRIES = 192;
  localparam int unsigned TRK_KEPT = 64;
  localparam int unsigned TRK_IDX_W = 8;
  localparam int unsigned PEND_ENTRIES = 64;
  localparam int unsigned PEND_KEPT = 8;
  localparam int unsigned PEND_IDX_W = 6;

  // Filter geometry
  localparam int unsigned SF_WAYS = 16;
  localparam int unsigned SF_WAY_W = 4;
  localparam int unsigned SF_RANK_W = 4;
  localparam int unsigned AGENT_W = 5;

  // Tag of a tracker entry, carried in agent_mask of every copy and echoed
  // by the answers: entry index in the low bits, generation above
  localparam int unsigned TRK_GEN_W = MAX_AGENTS - TRK_IDX_W;

  // One agent table entry
  typedef struct packed {
    logic              valid;
    logic [PORT_W-1:0] port;
    logic [NODE_W-1:0] node;
  } agent_cfg_t;

  // Release of a held message, with the port that holds it
  typedef struct packed {
    logic                  valid;
    logic                  drop;
    logic [PORT_W-1:0]     port;
    logic [IBUF_PTR_W-1:0] slot;
    logic                  gen;
  } slice_rel_t;

  // Snoop of a tracker entry handed to the multicast engine
  typedef struct packed {
    logic                  valid;
    logic [TRK_IDX_W-1:0]  entry;
    logic [MAX_AGENTS-1:0] targets;
    hdr_t                  hdr;
  } mc_load_t;

  // Cancel of an entry's copies that have not left on tx
  typedef struct packed {
    logic                 valid;
    logic [TRK_IDX_W-1:0] entry;
  } mc_cancel_t;

  // The engine's report of the copies a cancel removed
  typedef struct packed {
    logic                  valid;
    logic [TRK_IDX_W-1:0]  entry;
    logic [MAX_AGENTS-1:0] agents;
  } mc_cancelled_t;

  // Line address without the slice bits, as the tracker keeps it
  localparam int unsigned LINE_W = ADDR_W - SLICE_W;

  // Operation kinds inside a slice, the port kinds plus the slice's own
  typedef enum logic [2:0] {
    SOP_LOOKUP     = 3'd0,
    SOP_SNOOP      = 3'd1,
    SOP_COUNT      = 3'd2,
    SOP_COMPLETE   = 3'd3,
    SOP_EVICT_DONE = 3'd4,
    SOP_BI_RSP     = 3'd5,
    SOP_TIMEOUT    = 3'd6
  } slice_op_e;

  typedef enum logic [1:0] {
    TRK_REQ = 2'd0,
    TRK_SNP = 2'd1,
    TRK_BI  = 2'd2
  } trk_kind_e;

  // Tracker entry state that the searches read, kept in flops, besides
  // valid, generation, expired and start
  typedef struct packed {
    trk_kind_e             kind;
    logic [LINE_W-1:0]     line;
    logic [SF_WAY_W-1:0]   way;
    logic                  way_valid;
    logic [AGENT_W-1:0]    req_agent;
    logic [MAX_AGENTS-1:0] waiting;
    logic                  completed;
    logic                  own_snoop;
  } trk_entry_t;

  // Tracker entry state that only the decide stage reads, kept in a RAM
  typedef struct packed {
    logic [NODE_W-1:0]     req_node;
    logic [TXN_W-1:0]      req_txn;
    opcode_e               snp_opcode;
    logic [NODE_W-1:0]     snp_src;
    logic [TXN_W-1:0]      snp_txn;
    logic [NODE_W-1:0]     snp_orig;
    logic [MAX_AGENTS-1:0] keep;
  } trk_cold_t;

  // Pipeline stages after arbitrate, which hold a set
  localparam int unsigned SLICE_BUSY_STAGES = 4;

  // Slice operations that may push a release, and a generated response
  function automatic logic slice_op_releases(slice_op_e kind);
    return kind inside {SOP_LOOKUP, SOP_COUNT, SOP_EVICT_DONE};
  endfunction

  function automatic logic slice_op_generates(slice_op_e kind);
    return kind inside {SOP_SNOOP, SOP_TIMEOUT};
  endfunction

  // An operation in the slice pipeline
  typedef struct packed {
    logic                   valid;
    slice_op_e              kind;
    logic                   retry;
    logic [PEND_IDX_W-1:0]  pend_idx;
    logic [PORT_W-1:0]      port;
    logic [IBUF_PTR_W-1:0]  slot;
    logic                   gen;
    hdr_t                   hdr;
    logic [TRK_IDX_W-1:0]   entry;
    logic [TRK_GEN_W-1:0]   entry_gen;
  } slice_op_t;

endpackage
