// Reservations of aged pairs for the separable allocators
//
// An input with no reservation picks its first waiting aged pair at or after
// its pointer and reserves it unless the pair is granted in that cycle. From
// the next cycle the input takes no message of another pair and the output
// takes messages only from inputs that reserved it, so both come free
// together. The state is registered and reaches the grant only through the
// hold flags.
`include "csw_assert.svh"

module csw_alloc_reserve #(
    parameter int unsigned NUM_IN  = 16,
    parameter int unsigned NUM_OUT = 16
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // The pair holds an aged head, and one of them has room at the output
    input  logic [ NUM_IN-1:0][NUM_OUT-1:0] aged_head_i,
    input  logic [ NUM_IN-1:0][NUM_OUT-1:0] aged_room_i,
    input  logic [ NUM_IN-1:0]              in_busy_i,
    input  logic [NUM_OUT-1:0]              out_busy_i,
    input  logic [NUM_OUT-1:0][ NUM_IN-1:0] out_gnt_i,
    // Pair kept off its input or output by another pair's reservation
    output logic [ NUM_IN-1:0][NUM_OUT-1:0] held_o
);

  logic [NUM_IN-1:0][NUM_OUT-1:0] reserved_q, reserved_d;
  logic [NUM_IN-1:0] in_reserved_q, in_reserved_d;
  logic [NUM_OUT-1:0] out_reserved_q, out_reserved_d;
  logic [NUM_IN-1:0][NUM_OUT-1:0] aged_wait;
  logic [NUM_IN-1:0][NUM_OUT-1:0] reserve_pick;
  logic [NUM_IN-1:0] reserve_found;
  logic [NUM_IN-1:0][NUM_OUT-1:0] reserve_set;

  // Room is known only while the output is free, because the flags read empty
  // in the cycle after a multi-flit grant. A pair without room that reserves
  // while its output is busy lets go once input and output are free.
  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        aged_wait[i][o] = aged_head_i[i][o] && (aged_room_i[i][o] || out_busy_i[o]);
        held_o[i][o] = (in_reserved_q[i] || out_reserved_q[o]) && !reserved_q[i][o];
      end
    end
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_reserve
    // First waiting aged pair at or after the pointer, over twice the width
    logic [NUM_OUT-1:0] reserve_mask_q, reserve_mask_d;
    logic [2*NUM_OUT-1:0] reserve_wide_req, reserve_wide_gnt;
    logic [$clog2(2 * NUM_OUT)-1:0] reserve_wide_idx;

    assign reserve_wide_req = {aged_wait[i], aged_wait[i] & reserve_mask_q};

    csw_prio_arb #(
        .N(2 * NUM_OUT)
    ) u_reserve_pick (
        .req_i(reserve_wide_req),
        .gnt_o(reserve_wide_gnt),
        .idx_o(reserve_wide_idx),
        .any_o(reserve_found[i])
    );

    assign reserve_pick[i] = reserve_wide_gnt[NUM_OUT-1:0] | reserve_wide_gnt[2*NUM_OUT-1:NUM_OUT];

    // The pointer moves past the picked pair whether it reserves or is
    // granted, so a pair that keeps being granted at once cannot hold it
    always_comb begin
      logic past;
      past = 1'b0;
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        reserve_mask_d[o] = past;
        past |= reserve_pick[i][o];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        reserve_mask_q <= '1;
      end else if (reserve_found[i] && !in_reserved_q[i]) begin
        reserve_mask_q <= reserve_mask_d;
      end
    end

    logic unused_reserve_wide_idx;
    assign unused_reserve_wide_idx = ^reserve_wide_idx;

    `CSW_ASSERT(ReserveMaskThermometer, ((reserve_mask_q << 1) & ~reserve_mask_q) == '0)
    `CSW_ASSERT(OneReservationPerInput, $onehot0(reserved_q[i]))
  end

  // A reservation ends when its pair is granted, when its aged heads are
  // gone, or when input and output are free and the pair has no room
  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        reserve_set[i][o] = !in_reserved_q[i] && reserve_pick[i][o] && !out_gnt_i[o][i];
        reserved_d[i][o] = reserve_set[i][o] ||
            (reserved_q[i][o] && aged_head_i[i][o] && !out_gnt_i[o][i] &&
             (in_busy_i[i] || out_busy_i[o] || aged_room_i[i][o]));
      end
    end
    in_reserved_d  = '0;
    out_reserved_d = '0;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        in_reserved_d[i] |= reserved_d[i][o];
        out_reserved_d[o] |= reserved_d[i][o];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q     <= '0;
      in_reserved_q  <= '0;
      out_reserved_q <= '0;
    end else begin
      reserved_q     <= reserved_d;
      in_reserved_q  <= in_reserved_d;
      out_reserved_q <= out_reserved_d;
    end
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_IN >= 2 && NUM_OUT >= 2)

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_pair_check
      `CSW_ASSERT(GrantNotHeld, out_gnt_i[o][i] |-> !held_o[i][o])
    end
  end

endmodule
