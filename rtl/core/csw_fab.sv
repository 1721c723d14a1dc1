// Three-stage fabric of buffered 8x8 elements for 16 or 32 ports
//
// With E = NUM_PORTS/8 elements per stage and L = 8/E planes, output o of
// input element k goes to middle element o mod E on plane o div E, and a
// middle element sends plane l traffic for output element j out of its
// output j*L + l. So each input-output pair has eight paths. The tags follow
// the bit-permutation self-routing model: the path in stage one, the high
// egress port bits with the plane in stage two, the low three bits in stage
// three. A fenced middle element takes no new message from stage one.
`include "csw_assert.svh"

module csw_fab
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 32,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 256,
    // Flits one (class, egress port) queue of an element input buffer may
    // hold, and the queues of one egress port together, counted by the
    // sender on the link
    parameter int unsigned QUEUE_CAP = 12,
    parameter int unsigned OUTPUT_CAP = 20
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic       [           7:0] age_limit_i,
    input  logic                        tick_i,
    input  class_weight_t               class_weight_i,
    // Fence control and status, one bit per middle element
    input  logic       [MAX_MIDDLE-1:0] fence_i,
    output logic       [MAX_MIDDLE-1:0] empty_o,
    // Ingress side
    input  alloc_req_t                  alloc_req_i[NUM_PORTS][NUM_CLASSES][NUM_PORTS],
    output alloc_gnt_t                  alloc_gnt_o[NUM_PORTS],
    output logic                        alloc_gnt_voq_o[NUM_PORTS][NUM_CLASSES][NUM_PORTS],
    input  fab_meta_t                   in_meta_i  [NUM_PORTS],
    input  logic       [    FLIT_W-1:0] in_data_i  [NUM_PORTS],
    // Egress side
    output fab_meta_t                   out_meta_o [NUM_PORTS],
    output logic       [    FLIT_W-1:0] out_data_o [NUM_PORTS],
    input  buf_crd_t                    buf_crd_i  [NUM_PORTS]
);

  localparam int unsigned ELEM_PORTS = 8;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned NUM_ELEMS = NUM_PORTS / ELEM_PORTS;
  localparam int unsigned NUM_PLANES = ELEM_PORTS / NUM_ELEMS;
  localparam int unsigned PLANE_W = $clog2(NUM_PLANES);
  localparam int unsigned EGR_W = $clog2(NUM_PORTS);

  // Element input buffers. A link's credit comes back 6 cycles after its
  // grant, and a grant charges its whole message, so one link at full rate
  // holds up to 6 + 4 flits outstanding. The shared part of the buffer holds
  // that and 22 flits more for the queueing of uniform traffic at the element
  // outputs, on top of the VC reserves of the credit model (one flit per VC
  // and a whole message per data VC). Requests leave the loop's share to the
  // other classes, as they leave 16 flits of an egress buffer.
  localparam int unsigned CREDIT_LOOP = 6;
  localparam int unsigned ELEM_LOOP = CREDIT_LOOP + MAX_MSG_FLITS - 1;
  localparam int unsigned ELEM_QUEUE = 22;
  localparam int unsigned ELEM_SHARED = ELEM_LOOP + ELEM_QUEUE;
  localparam int unsigned ELEM_RESERVED = VCS_PER_CLASS * (NUM_CLASSES - 1 + MAX_MSG_FLITS);
  localparam int unsigned ELEM_REQ_KEEP = ELEM_LOOP;
  localparam int unsigned EBUF_REQ_KEEP = 16;
  localparam int unsigned ELEM_DEPTH = ELEM_RESERVED + ELEM_SHARED;

  if (NUM_PORTS != 16 && NUM_PORTS != 32) begin : g_ports_check
    $fatal(
        1, "csw_fab: NUM_PORTS = %0d, the multistage fabric is built for 16 or 32 ports", NUM_PORTS
    );
  end

  // Stage nets, indexed by element and element port
  fab_meta_t first_meta[NUM_ELEMS][ELEM_PORTS];
  logic [FLIT_W-1:0] first_data[NUM_ELEMS][ELEM_PORTS];
  buf_crd_t first_crd[NUM_ELEMS][ELEM_PORTS];
  logic [EGR_W-1:0] first_crd_dest[NUM_ELEMS][ELEM_PORTS];
  logic [NUM_ELEMS-1:0][ELEM_PORTS-1:0] first_idle;

  fab_meta_t middle_in_meta[NUM_ELEMS][ELEM_PORTS];
  logic [FLIT_W-1:0] middle_in_data[NUM_ELEMS][ELEM_PORTS];
  logic [TAG_W-1:0] middle_in_tag[NUM_ELEMS][ELEM_PORTS];
  buf_crd_t middle_in_crd[NUM_ELEMS][ELEM_PORTS];
  logic [EGR_W-1:0] middle_in_crd_dest[NUM_ELEMS][ELEM_PORTS];
  fab_meta_t middle_out_meta[NUM_ELEMS][ELEM_PORTS];
  logic [FLIT_W-1:0] middle_out_data[NUM_ELEMS][ELEM_PORTS];
  buf_crd_t middle_out_crd[NUM_ELEMS][ELEM_PORTS];
  logic [TAG_W-1:0] middle_out_crd_dest[NUM_ELEMS][ELEM_PORTS];
  logic [NUM_ELEMS-1:0] middle_empty;

  fab_meta_t last_in_meta[NUM_ELEMS][ELEM_PORTS];
  logic [FLIT_W-1:0] last_in_data[NUM_ELEMS][ELEM_PORTS];
  logic [TAG_W-1:0] last_in_tag[NUM_ELEMS][ELEM_PORTS];
  buf_crd_t last_in_crd[NUM_ELEMS][ELEM_PORTS];
  logic [TAG_W-1:0] last_in_crd_dest[NUM_ELEMS][ELEM_PORTS];
  fab_meta_t last_out_meta[NUM_ELEMS][ELEM_PORTS];
  logic [FLIT_W-1:0] last_out_data[NUM_ELEMS][ELEM_PORTS];
  buf_crd_t last_out_crd[NUM_ELEMS][ELEM_PORTS];
  logic [TAG_W-1:0] last_out_crd_dest[NUM_ELEMS][ELEM_PORTS];
  logic [NUM_ELEMS-1:0] last_empty;

  // Tick of the element ages, one in NUM_PATHS timer ticks. A flow from one rx
  // port spreads over the eight paths, so the front of its queue in an
  // element waits up to eight times as long as its ingress head would. With
  // the timer's own tick a class of small weight would turn aged there and
  // take more than its share of a congested egress.
  localparam int unsigned ELEM_TICK_W = $clog2(NUM_PATHS);

  logic [ELEM_TICK_W-1:0] elem_tick_count_q;
  logic elem_tick;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elem_tick_count_q <= '0;
    end else if (tick_i) begin
      elem_tick_count_q <= elem_tick_count_q + ELEM_TICK_W'(1);
    end
  end

  assign elem_tick = tick_i && elem_tick_count_q == ELEM_TICK_W'(NUM_PATHS - 1);

  // Age limit and tick, one register copy per element of stages two and
  // three, and class weights, one per element of every stage, so that the
  // register block and the timer drive only these copies across the die. The copies keep dont_touch because synthesis would merge
  // registers that always hold the same value. A new limit reaches the
  // element inputs a cycle later, and the tick is a cycle late everywhere.
  (* dont_touch = "true" *) logic [7:0] middle_age_limit_q[NUM_ELEMS];
  (* dont_touch = "true" *) logic [7:0] last_age_limit_q[NUM_ELEMS];
  (* dont_touch = "true" *) logic [NUM_ELEMS-1:0] middle_tick_q, last_tick_q;
  (* dont_touch = "true" *) class_weight_t first_weight_q[NUM_ELEMS];
  (* dont_touch = "true" *) class_weight_t middle_weight_q[NUM_ELEMS];
  (* dont_touch = "true" *) class_weight_t last_weight_q[NUM_ELEMS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned m = 0; m < NUM_ELEMS; m++) begin
        middle_age_limit_q[m] <= CSR_CTRL_RESET.age_limit;
        last_age_limit_q[m]   <= CSR_CTRL_RESET.age_limit;
        first_weight_q[m]     <= CSR_CTRL_RESET.class_weight;
        middle_weight_q[m]    <= CSR_CTRL_RESET.class_weight;
        last_weight_q[m]      <= CSR_CTRL_RESET.class_weight;
      end
      middle_tick_q <= '0;
      last_tick_q   <= '0;
    end else begin
      for (int unsigned m = 0; m < NUM_ELEMS; m++) begin
        middle_age_limit_q[m] <= age_limit_i;
        last_age_limit_q[m]   <= age_limit_i;
        first_weight_q[m]     <= class_weight_i;
        middle_weight_q[m]    <= class_weight_i;
        last_weight_q[m]      <= class_weight_i;
      end
      middle_tick_q <= {NUM_ELEMS{elem_tick}};
      last_tick_q   <= {NUM_ELEMS{elem_tick}};
    end
  end

  // Stage one
  for (genvar k = 0; k < NUM_ELEMS; k++) begin : g_first
    alloc_req_t req[ELEM_PORTS][NUM_CLASSES][NUM_PORTS];
    alloc_gnt_t gnt[ELEM_PORTS];
    logic gnt_voq[ELEM_PORTS][NUM_CLASSES][NUM_PORTS];
    fab_meta_t meta[ELEM_PORTS];
    logic [FLIT_W-1:0] data[ELEM_PORTS];

    for (genvar p = 0; p < ELEM_PORTS; p++) begin : g_port
      assign req[p] = alloc_req_i[k*ELEM_PORTS+p];
      assign alloc_gnt_o[k*ELEM_PORTS+p] = gnt[p];
      assign alloc_gnt_voq_o[k*ELEM_PORTS+p] = gnt_voq[p];
      assign meta[p] = in_meta_i[k*ELEM_PORTS+p];
      assign data[p] = in_data_i[k*ELEM_PORTS+p];
    end

    csw_fab_first #(
        .NUM_PORTS    (NUM_PORTS),
        .NUM_MIDDLE   (NUM_ELEMS),
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .FLIT_W       (FLIT_W),
        .BUF_DEPTH    (ELEM_DEPTH),
        .REQ_KEEP     (ELEM_REQ_KEEP),
        .QUEUE_CAP    (QUEUE_CAP),
        .OUTPUT_CAP   (OUTPUT_CAP)
    ) u_first (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .fence_i       (fence_i[NUM_ELEMS-1:0]),
        .class_weight_i(first_weight_q[k]),
        .req_i         (req),
        .gnt_o         (gnt),
        .gnt_voq_o     (gnt_voq),
        .in_meta_i     (meta),
        .in_data_i     (data),
        .out_meta_o    (first_meta[k]),
        .out_data_o    (first_data[k]),
        .buf_crd_i     (first_crd[k]),
        .buf_crd_dest_i(first_crd_dest[k]),
        .path_idle_o   (first_idle[k])
    );
  end

  // Stage one to stage two: path o of input element k is plane o div E of
  // middle element o mod E, on its input k*L + plane
  for (genvar k = 0; k < NUM_ELEMS; k++) begin : g_first_link
    for (genvar o = 0; o < ELEM_PORTS; o++) begin : g_path
      localparam int unsigned MIDDLE = o % NUM_ELEMS;
      localparam int unsigned PLANE = o / NUM_ELEMS;
      localparam int unsigned MIDDLE_IN = k * NUM_PLANES + PLANE;

      assign middle_in_meta[MIDDLE][MIDDLE_IN] = first_meta[k][o];
      assign middle_in_data[MIDDLE][MIDDLE_IN] = first_data[k][o];
      assign first_crd[k][o] = middle_in_crd[MIDDLE][MIDDLE_IN];
      assign first_crd_dest[k][o] = middle_in_crd_dest[MIDDLE][MIDDLE_IN];
    end
  end

  // Stage two tag: output element with the plane of the input
  for (genvar m = 0; m < NUM_ELEMS; m++) begin : g_middle_tag
    for (genvar i = 0; i < ELEM_PORTS; i++) begin : g_in
      localparam logic [PLANE_W-1:0] PLANE = PLANE_W'(i % NUM_PLANES);
      logic [PORT_W-1:0] dst;

      assign dst = middle_in_meta[m][i].dst_port;
      assign middle_in_tag[m][i] = TAG_W'({dst >> 3, PLANE});
    end
  end

  // Stage two
  for (genvar m = 0; m < NUM_ELEMS; m++) begin : g_middle
    csw_fab_elem #(
        .VCS_PER_CLASS (VCS_PER_CLASS),
        .FLIT_W        (FLIT_W),
        .BUF_DEPTH     (ELEM_DEPTH),
        .OUT_DEPTH     (ELEM_DEPTH),
        .OUT_REQ_KEEP  (ELEM_REQ_KEEP),
        .OUT_QUEUE_CAP (QUEUE_CAP),
        .OUT_OUTPUT_CAP(OUTPUT_CAP),
        .NUM_DEST      (NUM_PORTS)
    ) u_elem (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .age_limit_i   (middle_age_limit_q[m]),
        .tick_i        (middle_tick_q[m]),
        .class_weight_i(middle_weight_q[m]),
        .in_meta_i     (middle_in_meta[m]),
        .in_data_i     (middle_in_data[m]),
        .in_tag_i      (middle_in_tag[m]),
        .crd_o         (middle_in_crd[m]),
        .crd_dest_o    (middle_in_crd_dest[m]),
        .out_meta_o    (middle_out_meta[m]),
        .out_data_o    (middle_out_data[m]),
        .buf_crd_i     (middle_out_crd[m]),
        .buf_crd_dest_i(middle_out_crd_dest[m]),
        .empty_o       (middle_empty[m])
    );
  end

  // Stage two to stage three: output j*L + l of middle element m is input
  // m*L + l of output element j
  for (genvar m = 0; m < NUM_ELEMS; m++) begin : g_middle_link
    for (genvar o = 0; o < ELEM_PORTS; o++) begin : g_out
      localparam int unsigned LAST = o / NUM_PLANES;
      localparam int unsigned PLANE = o % NUM_PLANES;
      localparam int unsigned LAST_IN = m * NUM_PLANES + PLANE;

      assign last_in_meta[LAST][LAST_IN] = middle_out_meta[m][o];
      assign last_in_data[LAST][LAST_IN] = middle_out_data[m][o];
      assign middle_out_crd[m][o] = last_in_crd[LAST][LAST_IN];
      assign middle_out_crd_dest[m][o] = last_in_crd_dest[LAST][LAST_IN];
    end
  end

  // Stage three tag: the low bits of the egress port
  for (genvar j = 0; j < NUM_ELEMS; j++) begin : g_last_tag
    for (genvar i = 0; i < ELEM_PORTS; i++) begin : g_in
      assign last_in_tag[j][i] = last_in_meta[j][i].dst_port[TAG_W-1:0];
    end
  end

  // Stage three
  for (genvar j = 0; j < NUM_ELEMS; j++) begin : g_last
    for (genvar q = 0; q < ELEM_PORTS; q++) begin : g_port
      assign out_meta_o[j*ELEM_PORTS+q] = last_out_meta[j][q];
      assign out_data_o[j*ELEM_PORTS+q] = last_out_data[j][q];
      assign last_out_crd[j][q] = buf_crd_i[j*ELEM_PORTS+q];
      assign last_out_crd_dest[j][q] = '0;
    end

    csw_fab_elem #(
        .VCS_PER_CLASS(VCS_PER_CLASS),
        .FLIT_W       (FLIT_W),
        .BUF_DEPTH    (ELEM_DEPTH),
        .OUT_DEPTH    (EBUF_DEPTH),
        .OUT_REQ_KEEP (EBUF_REQ_KEEP),
        .NUM_DEST     (ELEM_PORTS)
    ) u_elem (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .age_limit_i   (last_age_limit_q[j]),
        .tick_i        (last_tick_q[j]),
        .class_weight_i(last_weight_q[j]),
        .in_meta_i     (last_in_meta[j]),
        .in_data_i     (last_in_data[j]),
        .in_tag_i      (last_in_tag[j]),
        .crd_o         (last_in_crd[j]),
        .crd_dest_o    (last_in_crd_dest[j]),
        .out_meta_o    (last_out_meta[j]),
        .out_data_o    (last_out_data[j]),
        .buf_crd_i     (last_out_crd[j]),
        .buf_crd_dest_i(last_out_crd_dest[j]),
        .empty_o       (last_empty[j])
    );
  end

  // Empty status: the middle element holds nothing and every stage-one path
  // into it has all its credits back
  logic [NUM_ELEMS-1:0] empty_d, empty_q;

  always_comb begin
    for (int unsigned m = 0; m < NUM_ELEMS; m++) begin
      empty_d[m] = middle_empty[m];
      for (int unsigned k = 0; k < NUM_ELEMS; k++) begin
        for (int unsigned o = 0; o < ELEM_PORTS; o++) begin
          if (o % NUM_ELEMS == m) begin
            empty_d[m] &= first_idle[k][o];
          end
        end
      end
    end
  end

  // Fence as the first stage sees it, a cycle after the register, and a
  // cycle later. In the first cycle of a new fence, stage one can still grant
  // onto the element's paths. Its idle flags are registered, so the bit
  // counts that grant only from the third cycle, and it is cleared in the
  // first two.
  logic [NUM_ELEMS-1:0] fence_q, fence_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      empty_q      <= '1;
      fence_q      <= '0;
      fence_prev_q <= '0;
    end else begin
      empty_q      <= empty_d;
      fence_q      <= fence_i[NUM_ELEMS-1:0];
      fence_prev_q <= fence_q;
    end
  end

  // Empty bits shown, cleared in the first two cycles of a new fence
  logic [NUM_ELEMS-1:0] empty_shown;

  assign empty_shown = empty_q & ~(fence_i[NUM_ELEMS-1:0] & ~fence_q) & ~(fence_q & ~fence_prev_q);
  assign empty_o = MAX_MIDDLE'(empty_shown);

  // Fence bits above the built middle elements
  if (NUM_ELEMS < MAX_MIDDLE) begin : g_unused_fence
    logic unused_fence;
    assign unused_fence = ^fence_i[MAX_MIDDLE-1:NUM_ELEMS];
  end

  logic unused_last_empty;
  assign unused_last_empty = ^last_empty;

  // Checks
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port_check
    `CSW_ASSERT(EgressGetsOwnFlits, out_meta_o[p].valid |-> out_meta_o[p].dst_port == PORT_W'(p))
  end

`ifndef SYNTHESIS
  // A fenced element that has drained stays empty until the fence clears.
  // The held-value macro keeps the previous cycle in a register of each
  // element, so the check does not rest on the simulator's own delay of
  // |=> or $past inside a loop.
  for (genvar m = 0; m < NUM_ELEMS; m++) begin : g_fence_check
    `CSW_ASSERT_HELD(FencedStaysEmpty, fence_q[m] && fence_prev_q[m] && empty_q[m], empty_q[m])
  end
`endif

endmodule
