// Per-VC flit queues in the shared egress buffer
//
// Every flit that reaches the egress is written into a free slot of the
// 64-flit RAM, and slots are linked into one queue per VC by a next-pointer
// array in flops. The allocator has reserved a slot for every flit, so we
// never check for room here and only assert it. The write slot is picked a
// cycle ahead, and push and pop come in one-hot per VC. Each queue keeps its
// head and second slot in flops, so a pop only steers a mux per VC and the
// slot after the second is looked up from registers before the pop arrives.
// A popped slot returns to the free map a cycle later.
`include "csw_assert.svh"

module csw_egress_buf
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_VCS = 8,
    parameter  int unsigned FLIT_W  = 512,
    parameter  int unsigned SLOTS   = EBUF_DEPTH,
    localparam int unsigned SLOT_W  = $clog2(SLOTS),
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // Incoming flit
    input logic               write_i,
    input logic [ FLIT_W-1:0] write_data_i,
    input logic [  LEN_W-1:0] write_len_i,
    input logic [ PORT_W-1:0] write_src_i,
    input logic [NUM_VCS-1:0] push_i,

    // Head removal
    input  logic [NUM_VCS-1:0] pop_i,
    input  logic               pop_read_i,
    output logic [ FLIT_W-1:0] read_data_o,
    output logic [ PORT_W-1:0] read_src_o,

    // Queue state
    output logic [NUM_VCS-1:0] nonempty_o,
    output logic [  LEN_W-1:0] head_len_o[NUM_VCS]
);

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
  logic [SLOT_W-1:0] second_d[NUM_VCS];
  logic [SLOT_W-1:0] second_q[NUM_VCS];
  logic [LEN_W-1:0] second_len_d[NUM_VCS];
  logic [LEN_W-1:0] second_len_q[NUM_VCS];

  logic [PORT_W-1:0] head_src_d[NUM_VCS];
  logic [PORT_W-1:0] head_src_q[NUM_VCS];
  logic [PORT_W-1:0] second_src_d[NUM_VCS];
  logic [PORT_W-1:0] second_src_q[NUM_VCS];

  logic [PORT_W-1:0] read_src_q;
  logic popped_q;
  logic [SLOT_W-1:0] popped_slot_q;

  // Write slot, picked a cycle ahead from the slots that stay free. The slot
  // written in this cycle is left out whether or not it is linked. A slot
  // freed in this cycle only joins the pick next cycle, which is early enough
  // because the allocator sees its credit several cycles later.
  logic [SLOTS-1:0] slot_hot_q;
  logic [SLOT_W-1:0] slot_q;
  logic slot_valid_q;
  logic [SLOTS-1:0] pick_from;
  logic [SLOTS-1:0] pick_hot;
  logic [SLOT_W-1:0] pick_idx;
  logic pick_any;

  assign pick_from = free_q & ~(write_i ? slot_hot_q : '0);

  csw_prio_arb #(
      .N(SLOTS)
  ) u_free_pick (
      .req_i(pick_from),
      .gnt_o(pick_hot),
      .idx_o(pick_idx),
      .any_o(pick_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hot_q <= SLOTS'(1);
      slot_q <= '0;
      slot_valid_q <= 1'b1;
    end else begin
      slot_hot_q <= pick_hot;
      slot_q <= pick_idx;
      slot_valid_q <= pick_any;
    end
  end

  // Popped slot, and the tail that a push links behind
  logic push_any;
  logic pop_any;
  logic [SLOT_W-1:0] pop_slot;
  logic [PORT_W-1:0] pop_src;
  logic [SLOT_W-1:0] push_tail;
  logic push_linked;

  assign push_any = push_i != '0;
  assign pop_any  = pop_i != '0;

  always_comb begin
    pop_slot = '0;
    pop_src = '0;
    push_tail = '0;
    push_linked = 1'b0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      pop_slot |= pop_i[vc] ? head_q[vc] : '0;
      pop_src |= pop_i[vc] ? head_src_q[vc] : '0;
      push_tail |= push_i[vc] ? tail_q[vc] : '0;
      push_linked |= push_i[vc] && count_q[vc] != '0;
    end
  end

  // Slot updates. The slot popped last cycle is freed now, so that the pop
  // only reaches registers of its own VC.
  always_comb begin
    free_d = free_q;
    next_d = next_q;
    next_len_d = next_len_q;
    src_d = src_q;

    if (push_any) begin
      free_d = free_d & ~slot_hot_q;
      src_d[slot_q] = write_src_i;
      if (push_linked) begin
        next_d[push_tail] = slot_q;
        next_len_d[push_tail] = write_len_i;
      end
    end

    if (popped_q) begin
      free_d[popped_slot_q] = 1'b1;
    end
  end

  // Queue updates
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_queue
    logic one, two;
    logic [COUNT_W-1:0] count_up;
    logic [COUNT_W-1:0] count_down;
    logic [SLOT_W-1:0] third;
    logic [LEN_W-1:0] third_len;
    logic [PORT_W-1:0] third_src;

    assign one = count_q[vc] == COUNT_W'(1);
    assign two = count_q[vc] == COUNT_W'(2);
    assign count_up = count_q[vc] + 1'b1;
    assign count_down = count_q[vc] - 1'b1;

    // Already linked whenever the queue holds three or more
    assign third = next_q[second_q[vc]];
    assign third_len = next_len_q[second_q[vc]];
    assign third_src = src_q[third];

    always_comb begin
      head_d[vc] = head_q[vc];
      tail_d[vc] = tail_q[vc];
      head_len_d[vc] = head_len_q[vc];
      second_d[vc] = second_q[vc];
      second_len_d[vc] = second_len_q[vc];
      head_src_d[vc] = head_src_q[vc];
      second_src_d[vc] = second_src_q[vc];
      count_d[vc] = count_q[vc];

      if (push_i[vc]) begin
        tail_d[vc] = slot_q;
      end

      if (pop_i[vc]) begin
        // The second moves up, or the pushed flit when the head was alone
        if (one) begin
          head_d[vc] = slot_q;
          head_len_d[vc] = write_len_i;
          head_src_d[vc] = write_src_i;
        end else begin
          head_d[vc] = second_q[vc];
          head_len_d[vc] = second_len_q[vc];
          head_src_d[vc] = second_src_q[vc];
        end
        if (two) begin
          second_d[vc] = slot_q;
          second_len_d[vc] = write_len_i;
          second_src_d[vc] = write_src_i;
        end else begin
          second_d[vc] = third;
          second_len_d[vc] = third_len;
          second_src_d[vc] = third_src;
        end
      end else if (push_i[vc]) begin
        if (count_q[vc] == '0) begin
          head_d[vc] = slot_q;
          head_len_d[vc] = write_len_i;
          head_src_d[vc] = write_src_i;
        end
        if (one) begin
          second_d[vc] = slot_q;
          second_len_d[vc] = write_len_i;
          second_src_d[vc] = write_src_i;
        end
      end

      if (push_i[vc] && !pop_i[vc]) begin
        count_d[vc] = count_up;
      end else if (pop_i[vc] && !push_i[vc]) begin
        count_d[vc] = count_down;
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
        second_q[vc] <= '0;
        second_len_q[vc] <= '0;
        head_src_q[vc] <= '0;
        second_src_q[vc] <= '0;
      end
      read_src_q <= '0;
      popped_q <= 1'b0;
      popped_slot_q <= '0;
    end else begin
      free_q <= free_d;
      next_q <= next_d;
      next_len_q <= next_len_d;
      src_q <= src_d;
      head_q <= head_d;
      tail_q <= tail_d;
      count_q <= count_d;
      head_len_q <= head_len_d;
      second_q <= second_d;
      second_len_q <= second_len_d;
      head_src_q <= head_src_d;
      second_src_q <= second_src_d;
      if (pop_read_i) begin
        read_src_q <= pop_src;
      end
      popped_q <= pop_any;
      popped_slot_q <= pop_slot;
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
      .waddr_i(slot_q),
      .wdata_i(write_data_i),
      .re_i   (pop_read_i),
      .raddr_i(pop_slot),
      .rdata_o(read_data_o)
  );

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_VCS >= 2 && NUM_VCS <= MAX_VCS && SLOTS >= 2)
  `CSW_ASSERT(NoOverflow, write_i |-> slot_valid_q && free_q[slot_q])
  `CSW_ASSERT(SlotOneHot, slot_valid_q |-> slot_hot_q == SLOTS'(1) << slot_q)
  `CSW_ASSERT(PushOneHot, $onehot0(push_i))
  `CSW_ASSERT(PopOneHot, $onehot0(pop_i))
  `CSW_ASSERT(PushIsWritten, push_any |-> write_i)
  `CSW_ASSERT(PopReadIsPop, pop_read_i |-> pop_any)
  `CSW_ASSERT(PopNotEmpty, pop_any |-> (pop_i & nonempty_o) == pop_i)
  `CSW_ASSERT(PopSlotInUse, pop_any |-> !free_q[pop_slot])
  `CSW_ASSERT(PopNotPopped, pop_any && popped_q |-> pop_slot != popped_slot_q)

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
  `CSW_ASSERT(OccupancyMatches, queued_total + COUNT_W'(popped_q) == used_total)
`endif

endmodule
