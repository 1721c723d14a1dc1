// Input buffer of one fabric element input, queued by (class, egress port)
//
// Every flit is written to the DEPTH-flit buffer as it arrives and registered
// with its slot, and from that register it is chained into its message. A
// message joins the queue of its (class, egress port) when its tail comes out
// of the register, and the head of every queue is offered to the element
// allocator, as is a whole message in that cycle when its queue is empty. A
// grant streams the message out one flit per cycle, and a message granted in
// that first cycle at zero load crosses at once, from the input register or
// from a read of its header made while its tail arrived. Each queue keeps its
// head and second message in flops, and a pop is fixed up from the message
// lists in the next cycle.
`include "csw_assert.svh"

module csw_fab_in
  import csw_pkg::*;
#(
    parameter  int unsigned FLIT_W  = 256,
    parameter  int unsigned DEPTH   = EBUF_DEPTH,
    // Egress ports queued apart: all of them in a middle element, the low
    // three bits in an output element
    parameter  int unsigned NUM_OUT = 8,
    localparam int unsigned OUT_W   = $clog2(NUM_OUT),
    localparam int unsigned NUM_Q   = NUM_CLASSES * NUM_OUT,
    localparam int unsigned Q_W     = CLS_W + OUT_W
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic       [       7:0] age_limit_i,
    input  logic                    tick_i,
    // Upstream link
    input  fab_meta_t               in_meta_i,
    input  logic       [FLIT_W-1:0] in_data_i,
    input  logic       [ OUT_W-1:0] in_tag_i,
    output buf_crd_t                crd_o,
    output logic       [ OUT_W-1:0] crd_out_o,
    // Heads of the queues that hold a whole message, and the grant, which
    // names the granted queue in port
    output alloc_req_t              req_o          [NUM_CLASSES][NUM_OUT],
    // Queues that hold a whole message, and the message completed in this
    // cycle with its queue, which may be granted when that queue is empty
    output logic       [ NUM_Q-1:0] waiting_o,
    output alloc_req_t              arrival_o,
    output logic       [ NUM_Q-1:0] arrival_hit_o,
    input  alloc_gnt_t              gnt_i,
    // The granted queue, one-hot, formed by the element from its offers so
    // that the grant needs no decode here. gnt_hit_i settles ahead of the
    // grant's valid bit, and gnt_take_i is the same once the grant is won
    // and zero without a grant.
    input  logic       [ NUM_Q-1:0] gnt_hit_i,
    input  logic       [ NUM_Q-1:0] gnt_take_i,
    // Crossing in the grant cycle: the completed message could cross now, as
    // its element output takes no other flit (cross_free_i), and the grant
    // of this cycle is that message's and it crosses (cross_i)
    input  logic                    cross_free_i,
    output logic                    arrival_cross_o,
    input  logic                    cross_i,
    // Read stream toward the crossbar. rd_out_o names the completed
    // message's queue while the read slot is idle.
    output fab_meta_t               rd_meta_o,
    output logic       [FLIT_W-1:0] rd_data_o,
    output logic       [ OUT_W-1:0] rd_out_o,
    output logic                    slot_busy_o,
    output logic                    empty_o
);

  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = PTR_W + 1;
  localparam int unsigned AGE_W = 8;

  // Message facts the allocator needs, kept at the head slot. The ports of
  // a flit are kept per slot beside it.
  typedef struct packed {
    logic [LEN_W-1:0] len;
    logic             ordered;
    logic [VC_W-1:0]  vc;
  } msg_info_t;

  typedef struct packed {
    logic [PORT_W-1:0] src;
    logic [PORT_W-1:0] dst;
  } msg_ports_t;

  // Slot of a flit on the link, and the input register
  logic link_valid;
  logic [PTR_W-1:0] alloc_slot;
  logic [DEPTH-1:0] free_q, free_d;
  logic free_any;

  assign link_valid = in_meta_i.valid;

  always_comb begin
    alloc_slot = '0;
    free_any   = 1'b0;
    for (int unsigned s = DEPTH; s > 0; s--) begin
      if (free_q[s-1]) begin
        alloc_slot = PTR_W'(s - 1);
        free_any   = 1'b1;
      end
    end
  end

  fab_meta_t in_meta_q;
  logic [FLIT_W-1:0] in_data_q;
  logic [OUT_W-1:0] in_tag_q;
  logic [PTR_W-1:0] in_slot_q;
  msg_ports_t ports_q[DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_meta_q <= '0;
      in_tag_q  <= '0;
      in_slot_q <= '0;
    end else begin
      in_meta_q <= in_meta_i;
      if (link_valid) begin
        in_tag_q  <= in_tag_i;
        in_slot_q <= alloc_slot;
      end
    end
  end

  // Queue of the message that a tail on the link completes, decoded ahead
  // of the input register so that the arrival reaches the queues and the
  // offers from a register of its own. A tail that is not a header belongs
  // to the open message, whose queue the flit in the input register may be
  // opening in this cycle.
  logic [NUM_Q-1:0] link_head_hit, link_done_hit, open_hit_d;
  logic [NUM_Q-1:0] arrival_hit_q;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      link_head_hit[q] = in_meta_i.cls == cls_e'(q / NUM_OUT) && in_tag_i == OUT_W'(q % NUM_OUT);
    end
    link_done_hit = '0;
    if (link_valid && in_meta_i.last) begin
      link_done_hit = in_meta_i.head ? link_head_hit : open_hit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrival_hit_q <= '0;
    end else begin
      arrival_hit_q <= link_done_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_valid) begin
      in_data_q <= in_data_i;
      ports_q[alloc_slot] <= '{src: in_meta_i.src_port, dst: in_meta_i.dst_port};
    end
  end

  // Arrival, from the input register
  hdr_t in_hdr;
  logic arrive, arrive_head, arrive_last;

  assign in_hdr = hdr_t'(in_data_q[HDR_W-1:0]);
  assign arrive = in_meta_q.valid;
  assign arrive_head = arrive && in_meta_q.head;
  assign arrive_last = arrive && in_meta_q.last;

  // Open message, at most one because a link never interleaves messages
  logic open_q;
  logic [PTR_W-1:0] open_head_q, open_last_q;
  logic [Q_W-1:0] open_q_idx_q;
  logic [NUM_Q-1:0] open_hit_q;
  msg_info_t open_info_q;
  msg_info_t head_arrival_info;

  always_comb begin
    head_arrival_info.len = in_hdr.len;
    head_arrival_info.ordered = in_hdr.ordered;
    head_arrival_info.vc = in_meta_q.vc;
  end

  // Queue of an arriving header, one-hot and zero for any other flit
  logic [NUM_CLASSES-1:0] head_cls_hit;
  logic [NUM_OUT-1:0] head_out_hit;
  logic [NUM_Q-1:0] head_hit;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      head_cls_hit[c] = in_meta_q.head && in_meta_q.cls == cls_e'(c);
    end
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      head_out_hit[o] = in_tag_q == OUT_W'(o);
    end
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      head_hit[q] = head_cls_hit[q/NUM_OUT] && head_out_hit[q%NUM_OUT];
    end
  end

  assign open_hit_d = !arrive ? open_hit_q : in_meta_q.last ? '0 : (head_hit | open_hit_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_hit_q <= '0;
    end else begin
      open_hit_q <= open_hit_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
      open_head_q <= '0;
      open_last_q <= '0;
      open_q_idx_q <= '0;
      open_info_q <= '0;
    end else if (arrive) begin
      open_q <= !in_meta_q.last;
      open_last_q <= in_slot_q;
      if (in_meta_q.head) begin
        open_head_q  <= in_slot_q;
        open_q_idx_q <= {in_meta_q.cls, in_tag_q};
        open_info_q  <= head_arrival_info;
      end
    end
  end

  // A message completed in this cycle
  logic [Q_W-1:0] done_q_idx;
  logic [NUM_Q-1:0] done_hit;
  logic [PTR_W-1:0] done_slot;
  msg_info_t done_info;

  assign done_q_idx = in_meta_q.head ? Q_W'({in_meta_q.cls, in_tag_q}) : open_q_idx_q;
  assign done_hit   = arrival_hit_q;
  assign done_slot  = in_meta_q.head ? in_slot_q : open_head_q;
  assign done_info  = in_meta_q.head ? head_arrival_info : open_info_q;

  // Queues
  logic [CNT_W-1:0] count_q[NUM_Q], count_d[NUM_Q];
  logic [PTR_W-1:0] head_q[NUM_Q], head_d[NUM_Q];
  logic [PTR_W-1:0] second_q[NUM_Q], second_d[NUM_Q];
  logic [PTR_W-1:0] tail_q[NUM_Q], tail_d[NUM_Q];
  msg_info_t head_info_q[NUM_Q], head_info_d[NUM_Q];
  msg_info_t second_info_q[NUM_Q], second_info_d[NUM_Q];
  logic [AGE_W-1:0] age_q[NUM_Q], age_d[NUM_Q];
  logic [NUM_Q-1:0] aged_q, aged_d;

  // Queue fill from the registers alone, to keep the count compares off the
  // grant and arrival paths. The waiting flag has a register of its own
  // because every offer starts from it.
  logic [NUM_Q-1:0] waiting_q, waiting_d;
  logic [NUM_Q-1:0] waiting, one_left, two_left, three_up;
  logic [CNT_W-1:0] count_up_flip[NUM_Q], count_down_flip[NUM_Q];

  // A count steps up by flipping its trailing ones and the bit above them,
  // and down by flipping its trailing zeros and the bit above them. Written
  // as an adder, the step was built behind the grant's select.
  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      logic ones, zeros;
      ones  = 1'b1;
      zeros = 1'b1;
      for (int unsigned b = 0; b < CNT_W; b++) begin
        count_up_flip[q][b]   = ones;
        count_down_flip[q][b] = zeros;
        ones &= count_q[q][b];
        zeros &= !count_q[q][b];
      end
      waiting[q]  = waiting_q[q];
      one_left[q] = count_q[q] == CNT_W'(1);
      two_left[q] = count_q[q] == CNT_W'(2);
      three_up[q] = count_q[q] >= CNT_W'(3);
    end
  end

  // Buffer lists. A message completed behind a waiting one is linked to the
  // tail whether or not the grant of this cycle pops that tail, because the
  // link of a popped message is never read again. That keeps the grant off
  // the write.
  logic [PTR_W-1:0] flit_next_q[DEPTH];
  logic [PTR_W-1:0] msg_next_q[DEPTH];
  msg_info_t info_q[DEPTH];
  logic msg_next_we;
  logic [PTR_W-1:0] msg_next_idx;

  always_comb begin
    msg_next_we  = (done_hit & waiting) != '0;
    msg_next_idx = '0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      msg_next_idx |= done_hit[q] ? tail_q[q] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (arrive && !in_meta_q.head) begin
      flit_next_q[open_last_q] <= in_slot_q;
    end
    if (arrive_head) begin
      info_q[in_slot_q] <= head_arrival_info;
    end
    if (msg_next_we) begin
      msg_next_q[msg_next_idx] <= done_slot;
    end
  end

  // Fix-up of the second after a pop, from the lists
  logic fix_valid_q, fix_valid_d;
  logic [Q_W-1:0] fix_q_idx_q, fix_q_idx_d;
  logic [PTR_W-1:0] fix_second;
  msg_info_t fix_second_info;

  assign fix_second = msg_next_q[head_q[fix_q_idx_q]];
  assign fix_second_info = info_q[fix_second];

  // Header read ahead. While the tail of a longer message is on the link we
  // read its header, when nothing else reads, so that the message can cross
  // in the cycle after, the first in which it can be granted.
  logic rd_valid_q, rd_more;
  logic ahead_re, ahead_q;
  logic [PTR_W-1:0] ahead_slot;

  assign ahead_re   = link_valid && in_meta_i.last && !in_meta_i.head;
  assign ahead_slot = in_meta_q.valid && in_meta_q.head ? in_slot_q : open_head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= 1'b0;
    end else begin
      ahead_q <= ahead_re && !gnt_i.valid && !rd_more;
    end
  end

  // The completed message crosses in its grant cycle when the read slot is
  // idle and its first flit is at hand: in the input register for a single
  // flit, on the RAM output after a read ahead otherwise. The read slot then
  // carries on from its second flit.
  logic arrival_ready;
  logic [PTR_W-1:0] second_flit_slot, done_read_slot;

  assign arrival_ready = arrive_last && !rd_valid_q && (in_meta_q.head || ahead_q);
  assign arrival_cross_o = arrival_ready && cross_free_i;
  assign second_flit_slot = (done_info.len == LEN_W'(1)) ? in_slot_q : flit_next_q[open_head_q];
  assign done_read_slot = arrival_cross_o && !in_meta_q.head ? second_flit_slot : done_slot;

  // Grant decode. The granted queue settles in the allocator's request stage
  // and the grant's valid bit only in its grant stage, so the valid bit is
  // applied last. The queue comes one-hot from the element, and its index
  // only goes into registers.
  logic [  Q_W-1:0] gnt_q_idx;
  logic [NUM_Q-1:0] gnt_hit;
  logic gnt_empty, gnt_from_arrival;
  logic [PTR_W-1:0] gnt_head, gnt_slot;
  msg_info_t gnt_head_info, gnt_info;

  assign gnt_q_idx = Q_W'({gnt_i.cls, OUT_W'(gnt_i.port)});

  always_comb begin
    gnt_head = '0;
    gnt_head_info = '0;
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      gnt_hit[q] = gnt_hit_i[q];
      gnt_head |= gnt_hit[q] ? head_q[q] : '0;
      gnt_head_info |= gnt_hit[q] ? head_info_q[q] : '0;
    end
    gnt_empty = (gnt_hit & ~waiting) != '0;
  end

  assign gnt_from_arrival = gnt_i.valid && gnt_empty;
  assign gnt_slot = gnt_empty ? done_read_slot : gnt_head;
  assign gnt_info = gnt_empty ? done_info : gnt_head_info;
  assign fix_valid_d = gnt_i.valid && (gnt_hit & three_up) != '0;
  assign fix_q_idx_d = gnt_q_idx;

  // AGE_LIMIT, copied into every input so that it reaches the queues from a
  // local register
  logic [7:0] age_limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_limit_q <= '0;
    end else begin
      age_limit_q <= age_limit_i;
    end
  end

  // Next state of each queue, formed both for a cycle without a grant of it
  // and for one with. The grant of the queue (gnt_take_i) settles only at the
  // end of the element allocator's grant stage, so it just selects between
  // the two.
  typedef struct packed {
    logic [CNT_W-1:0] count;
    logic             waiting;
    logic [PTR_W-1:0] head;
    msg_info_t        head_info;
    logic [PTR_W-1:0] second;
    msg_info_t        second_info;
    logic [PTR_W-1:0] tail;
    logic [AGE_W-1:0] age;
    logic             aged;
  } queue_next_t;

  always_comb begin
    for (int unsigned q = 0; q < NUM_Q; q++) begin
      logic granted, fixing;
      logic [PTR_W-1:0] second_now;
      msg_info_t second_info_now;
      logic [AGE_W-1:0] age_step;
      queue_next_t [1:0] next;

      fixing = fix_valid_q && fix_q_idx_q == Q_W'(q);
      second_now = fixing ? fix_second : second_q[q];
      second_info_now = fixing ? fix_second_info : second_info_q[q];
      age_step = (tick_i && age_q[q] != '1) ? age_q[q] + 1'b1 : age_q[q];

      for (int unsigned g = 0; g < 2; g++) begin
        logic pop, push, stay;
        pop = g == 1 && waiting[q];
        push = done_hit[q] && (waiting[q] || g == 0);

        next[g].count = count_q[q] ^ (push && !pop ? count_up_flip[q] : '0) ^
            (pop && !push ? count_down_flip[q] : '0);
        next[g].waiting = push || (waiting[q] && !(pop && one_left[q]));
        next[g].head = head_q[q];
        next[g].head_info = head_info_q[q];
        next[g].second = second_now;
        next[g].second_info = second_info_now;
        next[g].tail = push ? done_slot : tail_q[q];

        // The new head comes from the second, or from the message that
        // arrives when the queue holds only the popped one
        if (pop && !one_left[q]) begin
          next[g].head = second_now;
          next[g].head_info = second_info_now;
        end else if (push && (pop || !waiting[q])) begin
          next[g].head = done_slot;
          next[g].head_info = done_info;
        end

        // The second after this cycle is the arriving message, or is looked
        // up in the next cycle when a pop leaves two or more behind
        if (push && ((one_left[q] && !pop) || (two_left[q] && pop))) begin
          next[g].second = done_slot;
          next[g].second_info = done_info;
        end

        // Ages, and the age flag compared ahead of the cycle that offers it
        stay = waiting[q] && !pop;
        next[g].age = stay ? age_step : '0;
        next[g].aged = stay && age_limit_q != '0 && age_step >= age_limit_q;
      end

      granted = gnt_take_i[q];
      count_d[q] = next[granted].count;
      waiting_d[q] = next[granted].waiting;
      head_d[q] = next[granted].head;
      head_info_d[q] = next[granted].head_info;
      second_d[q] = next[granted].second;
      second_info_d[q] = next[granted].second_info;
      tail_d[q] = next[granted].tail;
      age_d[q] = next[granted].age;
      aged_d[q] = next[granted].aged;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        count_q[q] <= '0;
        head_q[q] <= '0;
        second_q[q] <= '0;
        tail_q[q] <= '0;
        head_info_q[q] <= '0;
        second_info_q[q] <= '0;
        age_q[q] <= '0;
      end
      aged_q <= '0;
      waiting_q <= '0;
      fix_valid_q <= 1'b0;
      fix_q_idx_q <= '0;
    end else begin
      count_q <= count_d;
      head_q <= head_d;
      second_q <= second_d;
      tail_q <= tail_d;
      head_info_q <= head_info_d;
      second_info_q <= second_info_d;
      age_q <= age_d;
      aged_q <= aged_d;
      waiting_q <= waiting_d;
      fix_valid_q <= fix_valid_d;
      fix_q_idx_q <= fix_q_idx_d;
    end
  end

  // Requests of the queue heads
  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_req_cls
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_req_out
      localparam int unsigned Q = c * NUM_OUT + o;

      always_comb begin
        req_o[c][o] = '0;
        req_o[c][o].valid = waiting[Q];
        req_o[c][o].aged = aged_q[Q];
        req_o[c][o].ordered = head_info_q[Q].ordered;
        req_o[c][o].vc = head_info_q[Q].vc;
        req_o[c][o].len = head_info_q[Q].len;
      end
    end
  end

  assign waiting_o = waiting;
  assign arrival_hit_o = done_hit;

  always_comb begin
    arrival_o = '0;
    arrival_o.valid = arrive_last;
    arrival_o.ordered = done_info.ordered;
    arrival_o.vc = done_info.vc;
    arrival_o.len = done_info.len;
  end

  // Read slot, one flit per cycle from the grant on. The RAM was written in
  // the cycle the flit was on the link, so a read in its arrival cycle out of
  // the input register already returns it.
  logic rd_head_q;
  logic [PTR_W-1:0] rd_slot_q;
  logic [LEN_W-1:0] rd_left_q;
  logic [OUT_W-1:0] rd_out_q;
  cls_e rd_cls_q;
  logic [VC_W-1:0] rd_vc_q, rd_in_vc_q;
  logic ram_re;
  logic [PTR_W-1:0] ram_raddr;
  logic [FLIT_W-1:0] ram_rdata;

  assign rd_more = rd_valid_q && rd_left_q != '0;
  assign ram_re  = gnt_i.valid || rd_more || ahead_re;

  always_comb begin
    if (gnt_i.valid) begin
      ram_raddr = gnt_slot;
    end else if (rd_more) begin
      ram_raddr = flit_next_q[rd_slot_q];
    end else begin
      ram_raddr = ahead_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_head_q <= 1'b0;
      rd_slot_q <= '0;
      rd_left_q <= '0;
      rd_out_q <= '0;
      rd_cls_q <= CLS_REQ;
      rd_vc_q <= '0;
      rd_in_vc_q <= '0;
    end else if (gnt_i.valid) begin
      rd_valid_q <= !cross_i || gnt_info.len != '0;
      rd_head_q <= !cross_i;
      rd_slot_q <= gnt_slot;
      rd_left_q <= gnt_info.len - LEN_W'(cross_i);
      rd_out_q <= OUT_W'(gnt_i.port);
      rd_cls_q <= gnt_i.cls;
      rd_vc_q <= gnt_i.vc;
      rd_in_vc_q <= gnt_info.vc;
    end else if (rd_more) begin
      rd_head_q <= 1'b0;
      rd_slot_q <= flit_next_q[rd_slot_q];
      rd_left_q <= rd_left_q - 1'b1;
    end else begin
      rd_valid_q <= 1'b0;
    end
  end

  csw_ram_1r1w #(
      .DEPTH          (DEPTH),
      .WIDTH          (FLIT_W),
      .CHECK_COLLISION(1'b0)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (link_valid),
      .waddr_i(alloc_slot),
      .wdata_i(in_data_i),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(ram_rdata)
  );

  // Crossbar source: the read slot, or the completed message crossing in
  // its grant cycle. The source select comes from registers, and only the
  // valid bit, the class and the VC wait for the grant.
  msg_ports_t rd_ports;

  assign rd_ports = ports_q[rd_slot_q];

  always_comb begin
    rd_meta_o = '0;
    rd_meta_o.valid = rd_valid_q || cross_i;
    if (rd_valid_q) begin
      rd_meta_o.src_port = rd_ports.src;
      rd_meta_o.dst_port = rd_ports.dst;
      rd_meta_o.cls = rd_cls_q;
      rd_meta_o.vc = rd_vc_q;
      rd_meta_o.head = rd_head_q;
      rd_meta_o.last = rd_left_q == '0;
    end else begin
      rd_meta_o.src_port = in_meta_q.src_port;
      rd_meta_o.dst_port = in_meta_q.dst_port;
      rd_meta_o.cls = gnt_i.cls;
      rd_meta_o.vc = gnt_i.vc;
      rd_meta_o.head = 1'b1;
      rd_meta_o.last = done_info.len == '0;
    end
  end

  assign rd_data_o = !rd_valid_q && in_meta_q.head ? in_data_q : ram_rdata;
  assign rd_out_o = rd_valid_q ? rd_out_q : done_q_idx[OUT_W-1:0];
  assign slot_busy_o = rd_valid_q;

  // Slots and credits
  logic [DEPTH-1:0] alloc_vec, release_vec;
  buf_crd_t crd_q;
  logic [OUT_W-1:0] crd_out_q;

  always_comb begin
    alloc_vec = '0;
    release_vec = '0;
    alloc_vec[alloc_slot] = link_valid;
    release_vec[rd_slot_q] = rd_valid_q;
    release_vec[done_slot] |= cross_i;
    free_d = (free_q & ~alloc_vec) | release_vec;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      crd_q <= '0;
      crd_out_q <= '0;
    end else begin
      free_q <= free_d;
      crd_q.valid <= rd_valid_q || cross_i;
      if (rd_valid_q) begin
        crd_q.cls <= rd_cls_q;
        crd_q.vc  <= rd_in_vc_q;
        crd_out_q <= rd_out_q;
      end else begin
        crd_q.cls <= cls_e'(done_q_idx[Q_W-1-:CLS_W]);
        crd_q.vc  <= done_info.vc;
        crd_out_q <= done_q_idx[OUT_W-1:0];
      end
    end
  end

  assign crd_o = crd_q;
  assign crd_out_o = crd_out_q;
  assign empty_o = &free_q && !rd_valid_q;

  // The grant's path and fast flag (which the element's allocator leaves
  // clear), the header fields other than length and order, and the granted
  // message's order bit are not needed here
  logic unused_fields;
  assign unused_fields = ^{gnt_i.path, gnt_i.port, gnt_i.fast, in_hdr, gnt_info.ordered};

  // Checks
  `CSW_ASSERT(SlotOnArrival, link_valid |-> free_any)
  `CSW_ASSERT(HeadOpensMessage, arrive |-> in_meta_q.head == !open_q)
  `CSW_ASSERT(OpenQueueOneHot, $onehot(open_hit_q) == open_q)
  `CSW_ASSERT(ArrivalQueueDecoded, arrival_hit_q == (arrive_last ? head_hit | open_hit_q : '0))
  `CSW_ASSERT(ArrivalKnown, !$isunknown(in_meta_i.valid))
  `CSW_ASSERT(LastMatchesLength, arrive_head |-> in_meta_q.last == (in_hdr.len == '0))
  `CSW_ASSERT(PayloadOnlyForData, arrive_head && in_hdr.len != '0 |-> in_meta_q.cls == CLS_DAT)
  `CSW_ASSERT(GrantHitMatches, gnt_i.valid |-> gnt_hit_i == NUM_Q'(1) << gnt_q_idx)
  `CSW_ASSERT(GrantTakeMatches, gnt_take_i == (gnt_i.valid ? gnt_hit_i : '0))
  `CSW_ASSERT(ArrivalGrantMatches, gnt_from_arrival |-> arrive_last && done_q_idx == gnt_q_idx)
  `CSW_ASSERT(CrossOnlyArrival, cross_i |-> gnt_from_arrival && arrival_cross_o)
  `CSW_ASSERT(CrossWhenAsked, gnt_from_arrival && arrival_cross_o |-> cross_i)
  `CSW_ASSERT(GrantAfterTail, gnt_i.valid |-> !rd_more)
  `CSW_ASSERT(TagInRange, link_valid && in_meta_i.head |-> !$isunknown(in_tag_i))
  `CSW_ASSERT(FreedSlotWasUsed, rd_valid_q |-> !free_q[rd_slot_q])
  `CSW_ASSERT(CrossedSlotWasUsed, cross_i |-> !free_q[done_slot])
  `CSW_ASSERT(NoReadWriteCollision, !(link_valid && ram_re && alloc_slot == ram_raddr))

  for (genvar q = 0; q < NUM_Q; q++) begin : g_q_check
    `CSW_ASSERT(CountInRange, count_q[q] <= CNT_W'(DEPTH))
    `CSW_ASSERT(WaitingMatchesCount, waiting_q[q] == (count_q[q] != '0))
  end

endmodule
