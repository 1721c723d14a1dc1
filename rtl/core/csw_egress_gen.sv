// Generated-message queues of one egress
//
// Error responses from the port's own ingress, error responses for messages
// that a stalled class discarded and, in filter builds, snoop copies and
// filtered responses from the slices each land in a two-entry queue, and
// the ready to each slice is a register. Per class we offer one queue head
// that fits: a VC of the class with no message open on tx and credit for all
// its flits. The VC is the lowest free one holding its dedicated credit, else
// the lowest free one. A snoop-copy queue is a two-slot ring that its slice
// mirrors: the slice pushes only into a free slot, may cancel a slot until
// the copy is taken, and hears of every copy that leaves, sent or dropped.
// A flag tells the egress while a slice's DATA_ERR is queued.
`include "csw_assert.svh"

module csw_egress_gen
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS
) (
    input logic clk_i,
    input logic rst_ni,

    // Sources
    input  gen_msg_t                   turn_msg_i,
    output logic                       turn_ready_o,
    input  gen_msg_t                   snp_msg_i    [NUM_SLICES],
    input  logic     [            1:0] snp_cancel_i [NUM_SLICES],
    output logic                       snp_pop_o    [NUM_SLICES],
    input  gen_msg_t                   rsp_msg_i    [NUM_SLICES],
    output logic                       rsp_ready_o  [NUM_SLICES],
    input  gen_msg_t                   stall_msg_i,
    // Registered room for one more stalled-port response
    output logic                       stall_room_o,
    // Classes stalled at this port, whose responses in the stalled-port
    // queue would only be discarded
    input  logic     [NUM_CLASSES-1:0] stall_flush_i,

    // Some queue head of the class holds a message
    output logic [NUM_CLASSES-1:0] pending_o,
    // A slice's data message (its DATA_ERR) is in a queue, from registers
    // and this cycle's pushes
    output logic                   slice_data_o,

    // Room on tx
    input logic [    NUM_VCS-1:0]                  vc_free_i,
    input logic [    NUM_VCS-1:0]                  ded_i,
    input logic [NUM_CLASSES-1:0][MAX_MSG_FLITS:0] room_i,

    // Offer per class
    output logic [NUM_CLASSES-1:0] req_o,
    output hdr_t                   hdr_o [NUM_CLASSES],
    output logic [       VC_W-1:0] vc_o  [NUM_CLASSES],
    input  logic [NUM_CLASSES-1:0] take_i
);

  localparam int unsigned NUM_QUEUES = 2 + 2 * NUM_SLICES;
  localparam int unsigned STALL_QUEUE = 1 + 2 * NUM_SLICES;
  localparam int unsigned ENTRY_W = $bits(cls_e) + $bits(hdr_t);

  typedef struct packed {
    cls_e cls;
    hdr_t hdr;
  } entry_t;

  // Queues, turnaround first, then snoop copies, then slice responses, then
  // the responses for stalled classes
  gen_msg_t source[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] source_ready;
  logic [NUM_QUEUES-1:0] head_valid;
  entry_t head[NUM_QUEUES];
  logic [NUM_QUEUES-1:0] pop;

  assign source[0] = turn_msg_i;
  assign turn_ready_o = source_ready[0];
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    assign source[1+slice] = snp_msg_i[slice];
    assign source[1+NUM_SLICES+slice] = rsp_msg_i[slice];
  end
  assign source[STALL_QUEUE] = stall_msg_i;

  // Slice data messages per response queue
  logic [NUM_QUEUES-1:0] slice_data;

  always_comb begin
    pending_o = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      pending_o[head[queue].cls] |= head_valid[queue];
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_queue
    entry_t entry_in;

    assign entry_in.cls = source[queue].cls;
    assign entry_in.hdr = source[queue].hdr;

    if (queue >= 1 && queue <= NUM_SLICES) begin : g_ring
      localparam int unsigned SLICE = queue - 1;

      cls_e slot_cls_q[2];
      hdr_t slot_hdr_q[2];
      logic [1:0] valid_q;
      logic wr_ptr_q;
      logic rd_ptr_q;
      logic drop;
      logic leave;
      logic pop_q;

      // A cancelled head is dropped at once and never offered
      assign drop  = valid_q[rd_ptr_q] && snp_cancel_i[SLICE][rd_ptr_q];
      assign leave = pop[queue] || drop;

      // The class is reset, since pending_o and the fit read it while the
      // slot is empty and an unknown there is not gated off in the netlist
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          valid_q    <= '0;
          wr_ptr_q   <= 1'b0;
          rd_ptr_q   <= 1'b0;
          pop_q      <= 1'b0;
          slot_cls_q <= '{default: CLS_REQ};
        end else begin
          if (source[queue].valid) begin
            valid_q[wr_ptr_q] <= 1'b1;
            wr_ptr_q <= !wr_ptr_q;
            slot_cls_q[wr_ptr_q] <= entry_in.cls;
          end
          if (leave) begin
            valid_q[rd_ptr_q] <= 1'b0;
            rd_ptr_q <= !rd_ptr_q;
          end
          pop_q <= leave;
        end
      end

      always_ff @(posedge clk_i) begin
        if (source[queue].valid) begin
          slot_hdr_q[wr_ptr_q] <= entry_in.hdr;
        end
      end

      assign source_ready[queue] = !valid_q[wr_ptr_q];
      assign head_valid[queue] = valid_q[rd_ptr_q] && !snp_cancel_i[SLICE][rd_ptr_q];
      assign head[queue].cls = slot_cls_q[rd_ptr_q];
      assign head[queue].hdr = slot_hdr_q[rd_ptr_q];
      assign snp_pop_o[SLICE] = pop_q;

      `CSW_ASSERT(PushIntoFreeSlot, source[queue].valid |-> !valid_q[wr_ptr_q])
      `CSW_ASSERT(DropNotTaken, drop |-> !pop[queue])
    end else begin : g_fifo
      logic [ENTRY_W-1:0] entry_out;
      logic [1:0] count;

      // The class, the entry's top bits, is reset like the ring's, since it
      // is read while the queue is empty
      csw_fifo #(
          .DEPTH  (2),
          .WIDTH  (ENTRY_W),
          .RESET_W($bits(cls_e))
      ) u_fifo (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .valid_i(source[queue].valid),
          .ready_o(source_ready[queue]),
          .data_i (entry_in),
          .valid_o(head_valid[queue]),
          .ready_i(pop[queue]),
          .data_o (entry_out),
          .count_o(count)
      );

      assign head[queue] = entry_t'(entry_out);

      // The room of the stalled-port queue goes to the top, so it leaves a
      // register. It counts this cycle's push but not its pop, which keeps
      // the tx pick off the path, and so it rises a cycle late after a pop.
      if (queue == STALL_QUEUE) begin : g_stall_room
        logic room_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            room_q <= 1'b0;
          end else begin
            room_q <= 3'(count) + 3'(source[queue].valid) < 3'd2;
          end
        end

        assign stall_room_o = room_q;

        `CSW_ASSERT(RoomIsReady, room_q |-> source_ready[queue])
      end else if (queue > NUM_SLICES) begin : g_rsp_ready
        // The ready to a slice leaves a register. It is loaded with the
        // ready of next cycle's count, and this cycle's pop only selects
        // between two compares at the end.
        logic [2:0] filled;
        logic ready_q;

        assign filled = 3'(count) + 3'(source[queue].valid && source_ready[queue]);

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            ready_q <= 1'b1;
          end else begin
            ready_q <= pop[queue] ? filled <= 3'd2 : filled < 3'd2;
          end
        end

        assign rsp_ready_o[queue-1-NUM_SLICES] = ready_q;

        `CSW_ASSERT(ReadyMatchesCount, ready_q == source_ready[queue])

        // The flag counts a push at once and a pop a cycle late, which
        // keeps the tx pick off its path
        logic [1:0] data_count_q;
        logic data_push;
        logic data_pop;

        assign data_push = source[queue].valid && source_ready[queue] &&
            source[queue].cls == CLS_DAT;
        assign data_pop = pop[queue] && head[queue].cls == CLS_DAT;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            data_count_q <= '0;
          end else begin
            data_count_q <= data_count_q + 2'(data_push) - 2'(data_pop);
          end
        end

        assign slice_data[queue] = data_count_q != '0 || data_push;

        `CSW_ASSERT(DataCountInQueue, data_count_q <= count)
        `CSW_ASSERT(DataCountHead,
                    head_valid[queue] && head[queue].cls == CLS_DAT |-> data_count_q != '0)
      end else begin : g_other_count
        logic unused_count;
        assign unused_count = ^count;
      end
    end
  end

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_slice_data
    if (queue <= NUM_SLICES || queue == STALL_QUEUE) begin : g_none
      assign slice_data[queue] = 1'b0;
    end
  end

  assign slice_data_o = slice_data != '0;

  // Free VC per class
  logic [NUM_CLASSES-1:0] free_any;
  logic [NUM_CLASSES-1:0] free_ded;
  logic [VC_W-1:0] free_vc[NUM_CLASSES];

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_free
    logic [VCS_PER_CLASS-1:0] free;
    logic [VCS_PER_CLASS-1:0] free_with_ded;

    assign free = vc_free_i[cls*VCS_PER_CLASS+:VCS_PER_CLASS];
    assign free_with_ded = free & ded_i[cls*VCS_PER_CLASS+:VCS_PER_CLASS];
    assign free_any[cls] = free != '0;
    assign free_ded[cls] = free_with_ded != '0;

    always_comb begin
      free_vc[cls] = '0;
      for (int vc = VCS_PER_CLASS - 1; vc >= 0; vc--) begin
        if (free_ded[cls] ? free_with_ded[vc] : free[vc]) begin
          free_vc[cls] = VC_W'(vc);
        end
      end
    end
  end

  // Heads that fit
  logic [NUM_QUEUES-1:0] fits;

  // A head of len payload flits needs len shared credits besides a free
  // VC's dedicated one, or len + 1 without, read from the room flags
  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_fit
    logic [MAX_MSG_FLITS:0] room;
    logic [MAX_MSG_FLITS:0] need_len;
    logic enough;

    assign room = room_i[head[queue].cls];
    assign need_len = free_ded[head[queue].cls] ? room : room >> 1;

    always_comb begin
      enough = 1'b0;
      for (int unsigned step = 0; step <= MAX_MSG_FLITS; step++) begin
        enough |= head[queue].hdr.len == LEN_W'(step) && need_len[step];
      end
    end

    assign fits[queue] = head_valid[queue] && free_any[head[queue].cls] && enough;
  end

  // Pick per class
  logic [NUM_QUEUES-1:0] class_gnt[NUM_CLASSES];

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_pick
    logic [NUM_QUEUES-1:0] class_req;
    logic [NUM_QUEUES-1:0] gnt;
    logic [$clog2(NUM_QUEUES)-1:0] unused_idx;

    for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_req
      assign class_req[queue] = fits[queue] && head[queue].cls == cls_e'(cls);
    end

    csw_rr_arb #(
        .N(NUM_QUEUES)
    ) u_queue_arb (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .req_i   (class_req),
        .update_i(take_i[cls]),
        .gnt_o   (gnt),
        .idx_o   (unused_idx),
        .any_o   (req_o[cls])
    );

    always_comb begin
      hdr_o[cls] = '0;
      for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
        hdr_o[cls] |= gnt[queue] ? head[queue].hdr : '0;
      end
    end

    assign vc_o[cls] = free_vc[cls];
    assign class_gnt[cls] = gnt;
  end

  // Pop the granted head of the class that was taken
  always_comb begin
    pop = '0;
    for (int unsigned queue = 0; queue < NUM_QUEUES; queue++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        pop[queue] |= take_i[cls] && class_gnt[cls][queue];
      end
    end
    pop[STALL_QUEUE] |= stall_flush_i[head[STALL_QUEUE].cls] && head_valid[STALL_QUEUE];
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS)
  `CSW_ASSERT(TakeOffered, (take_i & ~req_o) == '0)

  for (genvar queue = 0; queue < NUM_QUEUES; queue++) begin : g_check
    gen_msg_t msg;
    assign msg = source[queue];

    `CSW_ASSERT(ClassMatchesOpcode, msg.valid |-> msg.cls == opcode_class(msg.hdr.opcode))
    `CSW_ASSERT(PayloadOnlyData, msg.valid |-> msg.hdr.len == '0 || msg.cls == CLS_DAT)
    `CSW_ASSERT(LenInRange, msg.valid |-> msg.hdr.len <= LEN_W'(MAX_PAYLOAD_FLITS))
    if (queue < 1 || queue > NUM_SLICES) begin : g_held
      `CSW_ASSERT_HELD(SourceHeld, msg.valid && !source_ready[queue], msg)
    end

    // Read while the queue is empty too
    `CSW_ASSERT(HeadClassKnown, !$isunknown(head[queue].cls))
  end

  // The discard slots are handed out only while this queue has room
  `CSW_ASSERT(StallPushHasRoom, stall_msg_i.valid |-> source_ready[STALL_QUEUE])

endmodule
