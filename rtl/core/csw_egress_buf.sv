// Per-VC flit queues in the shared egress buffer
//
// Every flit that reaches the egress is written into a free slot of the
// 64-flit RAM, and slots are linked into one queue per VC by a next-pointer
// array in flops. The allocator has reserved a slot for every flit, so we
// never check for room here and only assert it. A pop hands the head slot
// back to the free map at once and can issue the RAM read in the same cycle.
`include "csw_assert.svh"

module csw_egress_buf
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_VCS  = 8,
    parameter  int unsigned FLIT_W   = 512,
    localparam int unsigned VC_IDX_W = $clog2(NUM_VCS),
    localparam int unsigned COUNT_W  = $clog2(EBUF_DEPTH + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Incoming flit
    input logic                write_i,
    input logic [  FLIT_W-1:0] write_data_i,
    input logic [   LEN_W-1:0] write_len_i,
    input logic [  PORT_W-1:0] write_src_i,
    input logic                push_i,
    input logic [VC_IDX_W-1:0] push_vc_i,

    // Head removal
    input  logic                pop_i,
    input  logic [VC_IDX_W-1:0] pop_vc_i,
    input  logic                pop_read_i,
    output logic [  FLIT_W-1:0] read_data_o,
    output logic [  PORT_W-1:0] read_src_o,

    // Queue state
    output logic [NUM_VCS-1:0] nonempty_o,
    output logic [  LEN_W-1:0] head_len_o[NUM_VCS]
);

  localparam int unsigned SLOTS = EBUF_DEPTH;
  localparam int unsigned SLOT_W = EBUF_PTR_W;

  // Slot state
  logic [SLOTS-1:0] free_d, free_q;
  logic [SLOT_W-1:0] next_d[SLOTS];
  logic [SLOT_W-1:0] next_q[SLOTS];
  logic [LEN_W-1:0] next_len_d[SLOTS];
  logic [LEN_W-1:0] next_len_q[SLOTS];
  logic [PORT_W-1:0] src_d[SLOTS];
  logic [PORT_W-1:0] src_q[SLOTS];

  // Queue state
  logic [SLOT_W-1:0] head_d[NUM_VCS];
  logic [SLOT_W-1:0] head_q[NUM_VCS];
  logic [SLOT_W-1:0] tail_d[NUM_VCS];
  logic [SLOT_W-1:0] tail_q[NUM_VCS];
  logic [COUNT_W-1:0] count_d[NUM_VCS];
  logic [COUNT_W-1:0] count_q[NUM_VCS];
  logic [LEN_W-1:0] head_len_d[NUM_VCS];
  logic [LEN_W-1:0] head_len_q[NUM_VCS];

  logic [PORT_W-1:0] read_src_q;

  // Free slot pick
  logic [SLOTS-1:0] free_gnt;
  logic [SLOT_W-1:0] write_slot;
  logic free_any;

  csw_prio_arb #(
      .N(SLOTS)
  ) u_free_pick (
      .req_i(free_q),
      .gnt_o(free_gnt),
      .idx_o(write_slot),
      .any_o(free_any)
  );

  // Head slot and its successor
  logic [ SLOT_W-1:0] pop_slot;
  logic [ SLOT_W-1:0] pop_next;
  logic [  LEN_W-1:0] pop_next_len;
  logic [ SLOT_W-1:0] push_tail;
  logic [COUNT_W-1:0] push_count;

  assign pop_slot = head_q[pop_vc_i];
  assign pop_next = next_q[pop_slot];
  assign pop_next_len = next_len_q[pop_slot];
  assign push_tail = tail_q[push_vc_i];
  assign push_count = count_q[push_vc_i];

  // Slot updates
  always_comb begin
    free_d = free_q;
    next_d = next_q;
    next_len_d = next_len_q;
    src_d = src_q;

    if (push_i) begin
      free_d[write_slot] = 1'b0;
      src_d[write_slot]  = write_src_i;
      if (push_count != '0) begin
        next_d[push_tail] = write_slot;
        next_len_d[push_tail] = write_len_i;
      end
    end

    if (pop_i) begin
      free_d[pop_slot] = 1'b1;
    end
  end

  // Queue updates
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_queue
    logic push_here;
    logic pop_here;
    logic last_one;

    assign push_here = push_i && push_vc_i == VC_IDX_W'(vc);
    assign pop_here  = pop_i && pop_vc_i == VC_IDX_W'(vc);
    assign last_one  = count_q[vc] == COUNT_W'(1);

    always_comb begin
      head_d[vc] = head_q[vc];
      tail_d[vc] = tail_q[vc];
      head_len_d[vc] = head_len_q[vc];
      count_d[vc] = count_q[vc];

      if (push_here) begin
        tail_d[vc] = write_slot;
      end

      // The pushed flit becomes the head when the queue is empty, or when
      // the only queued flit leaves in the same cycle.
      if (push_here && (count_q[vc] == '0 || (pop_here && last_one))) begin
        head_d[vc] = write_slot;
        head_len_d[vc] = write_len_i;
      end else if (pop_here && !last_one) begin
        head_d[vc] = pop_next;
        head_len_d[vc] = pop_next_len;
      end

      if (push_here && !pop_here) begin
        count_d[vc] = count_q[vc] + 1'b1;
      end else if (pop_here && !push_here) begin
        count_d[vc] = count_q[vc] - 1'b1;
      end
    end

    assign nonempty_o[vc] = count_q[vc] != '0;
    assign head_len_o[vc] = head_len_q[vc];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        next_q[slot] <= '0;
        next_len_q[slot] <= '0;
        src_q[slot] <= '0;
      end
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        head_q[vc] <= '0;
        tail_q[vc] <= '0;
        count_q[vc] <= '0;
        head_len_q[vc] <= '0;
      end
      read_src_q <= '0;
    end else begin
      free_q <= free_d;
      next_q <= next_d;
      next_len_q <= next_len_d;
      src_q <= src_d;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      head_len_q <= head_len_d;
      if (pop_i && pop_read_i) begin
        read_src_q <= src_q[pop_slot];
      end
    end
  end

  assign read_src_o = read_src_q;

  // Flit storage
  csw_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH(FLIT_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_i),
      .waddr_i(write_slot),
      .wdata_i(write_data_i),
      .re_i   (pop_i && pop_read_i),
      .raddr_i(pop_slot),
      .rdata_o(read_data_o)
  );

  logic unused_free_gnt;
  assign unused_free_gnt = ^free_gnt;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_VCS >= 2 && NUM_VCS <= MAX_VCS)
  `CSW_ASSERT(NoOverflow, write_i |-> free_any)
  `CSW_ASSERT(PushIsWritten, push_i |-> write_i)
  `CSW_ASSERT(PopNotEmpty, pop_i |-> count_q[pop_vc_i] != '0)
  if ((NUM_VCS & (NUM_VCS - 1)) != 0) begin : g_vc_check
    `CSW_ASSERT(PushVcInRange, push_i |-> push_vc_i < VC_IDX_W'(NUM_VCS))
    `CSW_ASSERT(PopVcInRange, pop_i |-> pop_vc_i < VC_IDX_W'(NUM_VCS))
  end
  `CSW_ASSERT(PopSlotInUse, pop_i |-> !free_q[pop_slot])

`ifndef SYNTHESIS
  // Occupancy of the queues matches the slots in use
  logic [COUNT_W-1:0] queued_total;
  logic [COUNT_W-1:0] used_total;
  always_comb begin
    queued_total = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      queued_total += count_q[vc];
    end
    used_total = '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      used_total += COUNT_W'(!free_q[slot]);
    end
  end
  `CSW_ASSERT(OccupancyMatches, queued_total == used_total)
`endif

endmodule
