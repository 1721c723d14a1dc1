// Buffered 8x8 crossbar element of the multistage fabric
//
// Each input registers its link and buffers by (class, egress port), and
// offers each output, per class, the queues whose downstream queue is open,
// in round-robin order. The element allocator matches whole messages to
// outputs with the same rules as the flat fabric: class priority, round
// robin, the age override, and a whole message charged against the
// downstream buffer at grant. A message is granted in the cycle after its
// tail arrives at the earliest and crosses the crossbar into the output
// register in the cycle after its grant, or at zero load in its grant cycle,
// so an idle element adds two cycles.
`include "csw_assert.svh"

module csw_fab_elem
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 256,
    // Flits in each input buffer, and in each buffer behind an output
    parameter int unsigned BUF_DEPTH = EBUF_DEPTH,
    parameter int unsigned OUT_DEPTH = EBUF_DEPTH,
    // Shared flits of a buffer behind an output that requests leave free
    parameter int unsigned OUT_REQ_KEEP = 16,
    // Flits one (class, egress port) queue of a downstream element buffer
    // may hold (0 where the outputs feed egress buffers), and the queues of
    // one egress port together
    parameter int unsigned OUT_QUEUE_CAP = 0,
    parameter int unsigned OUT_OUTPUT_CAP = 20,
    // Egress ports the element reaches: 8 for an output element, every port
    // of the fabric for a middle element
    parameter int unsigned NUM_DEST = 8,
    // Inputs built. The proofs leave out inputs that carry no traffic, which
    // then offer nothing and hold no flit.
    parameter logic [7:0] INPUTS_BUILT = 8'hff,
    localparam int unsigned NUM_PORTS = 8,
    localparam int unsigned TAG_W = 3,
    localparam int unsigned DEST_W = $clog2(NUM_DEST)
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic          [       7:0] age_limit_i,
    input  logic                       tick_i,
    // Class weights of the egress, for the order of classes at each output
    input  class_weight_t              class_weight_i,
    // Inputs from the upstream stage
    input  fab_meta_t                  in_meta_i     [NUM_PORTS],
    input  logic          [FLIT_W-1:0] in_data_i     [NUM_PORTS],
    input  logic          [ TAG_W-1:0] in_tag_i      [NUM_PORTS],
    output buf_crd_t                   crd_o         [NUM_PORTS],
    output logic          [DEST_W-1:0] crd_dest_o    [NUM_PORTS],
    // Outputs to the downstream stage
    output fab_meta_t                  out_meta_o    [NUM_PORTS],
    output logic          [FLIT_W-1:0] out_data_o    [NUM_PORTS],
    input  buf_crd_t                   buf_crd_i     [NUM_PORTS],
    input  logic          [ TAG_W-1:0] buf_crd_dest_i[NUM_PORTS],
    // Holds no flit
    output logic                       empty_o
);

  // Each output leads to the egress ports of one output element. Input i of a
  // middle element carries plane i mod L, and output j*L + l carries plane l
  // to output element j, so input i reaches the ports of output element j
  // through output j*L + (i mod L) only.
  localparam int unsigned NUM_PLANES = NUM_PORTS * NUM_PORTS / NUM_DEST;
  localparam int unsigned CANDS = (NUM_DEST == NUM_PORTS) ? 1 : NUM_PORTS;

  // Input buffers
  alloc_req_t req[NUM_PORTS][NUM_CLASSES][NUM_DEST];
  logic [NUM_CLASSES*NUM_DEST-1:0] waiting[NUM_PORTS];
  alloc_req_t arrival[NUM_PORTS];
  logic [NUM_CLASSES*NUM_DEST-1:0] arrival_hit[NUM_PORTS];
  alloc_req_t req_open[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  logic [DEST_W-1:0] req_dest[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  alloc_gnt_t gnt[NUM_PORTS];
  alloc_gnt_t gnt_in[NUM_PORTS];
  logic [DEST_W-1:0] gnt_dest[NUM_PORTS];
  fab_meta_t rd_meta[NUM_PORTS];
  logic [FLIT_W-1:0] rd_data[NUM_PORTS];
  logic [DEST_W-1:0] rd_dest[NUM_PORTS];
  logic [TAG_W-1:0] rd_out[NUM_PORTS];
  logic [NUM_PORTS-1:0] in_empty;
  logic [NUM_PORTS-1:0] slot_busy, arrival_cross, cross_free, crossing;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] offered_arrival;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0][CANDS-1:0] offer_hit;
  logic [NUM_CLASSES*NUM_DEST-1:0] gnt_hit[NUM_PORTS], gnt_take[NUM_PORTS];
  logic gnt_voq[NUM_PORTS][NUM_CLASSES][NUM_PORTS];

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    always_comb begin
      gnt_in[i] = gnt[i];
      gnt_in[i].port = PORT_W'(gnt_dest[i]);
    end

    if (INPUTS_BUILT[i]) begin : g_built
      csw_fab_in #(
          .FLIT_W (FLIT_W),
          .DEPTH  (BUF_DEPTH),
          .NUM_OUT(NUM_DEST)
      ) u_in (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .age_limit_i    (age_limit_i),
          .tick_i         (tick_i),
          .in_meta_i      (in_meta_i[i]),
          .in_data_i      (in_data_i[i]),
          .in_tag_i       (DEST_W'(in_meta_i[i].dst_port)),
          .crd_o          (crd_o[i]),
          .crd_out_o      (crd_dest_o[i]),
          .req_o          (req[i]),
          .waiting_o      (waiting[i]),
          .arrival_o      (arrival[i]),
          .arrival_hit_o  (arrival_hit[i]),
          .gnt_i          (gnt_in[i]),
          .gnt_hit_i      (gnt_hit[i]),
          .gnt_take_i     (gnt_take[i]),
          .cross_free_i   (cross_free[i]),
          .arrival_cross_o(arrival_cross[i]),
          .cross_i        (crossing[i]),
          .rd_meta_o      (rd_meta[i]),
          .rd_data_o      (rd_data[i]),
          .rd_out_o       (rd_dest[i]),
          .slot_busy_o    (slot_busy[i]),
          .empty_o        (in_empty[i])
      );
    end else begin : g_left_out
      assign crd_o[i] = '0;
      assign crd_dest_o[i] = '0;
      assign req[i] = '{default: '0};
      assign waiting[i] = '0;
      assign arrival[i] = '0;
      assign arrival_hit[i] = '0;
      assign rd_meta[i] = '0;
      assign rd_data[i] = '0;
      assign rd_dest[i] = '0;
      assign slot_busy[i] = 1'b0;
      assign arrival_cross[i] = 1'b0;
      assign in_empty[i] = 1'b1;

      logic unused_cross;
      assign unused_cross = ^{cross_free[i], crossing[i], gnt_in[i], gnt_hit[i], gnt_take[i]};

      `CSW_ASSERT(LeftOutIdle, !in_meta_i[i].valid)
    end

    // Output of the message being read
    if (CANDS == 1) begin : g_out_direct
      assign rd_out[i] = TAG_W'(rd_dest[i]);
    end else begin : g_out_plane
      assign rd_out[i] = TAG_W'((int'(rd_dest[i]) / NUM_PORTS) * NUM_PLANES + i % NUM_PLANES);
    end
  end

  // Queue caps of the downstream element buffers, which queue by (class,
  // egress port mod 8). A queue is offered only while its queue there, and
  // the queues of its egress port together, are below their caps.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0][NUM_PORTS-1:0] queue_open;

  if (OUT_QUEUE_CAP != 0) begin : g_cap
    localparam int unsigned SHARE_SETS = 2 ** (NUM_CLASSES - 1);
    localparam int unsigned SHARE_W = $clog2(OUT_QUEUE_CAP + 1);

    logic [NUM_CLASSES-1:0][SHARE_SETS-1:0][SHARE_W-1:0] share;

    // Classes with a whole message waiting for each egress port on the inputs
    // of each plane, which count toward the class shares of the plane's
    // outputs. Where every input reaches every output there is one plane.
    localparam int unsigned WAIT_PLANES = (CANDS == 1) ? 1 : NUM_PLANES;

    logic [WAIT_PLANES-1:0][NUM_CLASSES-1:0][NUM_DEST-1:0] plane_waiting_d, plane_waiting_q;

    always_comb begin
      plane_waiting_d = '0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          plane_waiting_d[i%WAIT_PLANES][c] |= waiting[i][c*NUM_DEST+:NUM_DEST];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        plane_waiting_q <= '0;
      end else begin
        plane_waiting_q <= plane_waiting_d;
      end
    end

    csw_fab_share #(
        .CAP    (OUT_QUEUE_CAP),
        .OUT_CAP(OUT_OUTPUT_CAP)
    ) u_share (
        .clk_i   (clk_i),
        .rst_ni  (rst_ni),
        .weight_i(class_weight_i),
        .share_o (share)
    );

    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      localparam int unsigned BASE = (CANDS == 1) ? 0 : (o / NUM_PLANES) * NUM_PORTS;
      logic gnt_valid;
      cls_e gnt_cls;
      logic [TAG_W-1:0] gnt_next;
      logic [LEN_W-1:0] gnt_len;
      logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] out_waiting;

      always_comb begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          out_waiting[c] = plane_waiting_q[o%WAIT_PLANES][c][BASE+:NUM_PORTS];
        end
      end

      always_comb begin
        logic [CLS_W-1:0] cls;
        gnt_valid = 1'b0;
        cls = '0;
        gnt_next = '0;
        gnt_len = '0;
        for (int unsigned i = 0; i < NUM_PORTS; i++) begin
          if (gnt[i].valid && gnt[i].port == PORT_W'(o)) begin
            gnt_valid = 1'b1;
            cls |= CLS_W'(gnt[i].cls);
            gnt_next |= TAG_W'(gnt_dest[i]);
            gnt_len |= req_open[i][gnt[i].cls][o].len;
          end
        end
        gnt_cls = cls_e'(cls);
      end

      // The credits come from the next element across the die, so the caps
      // take them from a register, as the allocator does, and a freed flit
      // opens a queue a cycle later
      buf_crd_t cap_crd_q;
      logic [TAG_W-1:0] cap_crd_dest_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          cap_crd_q <= '0;
          cap_crd_dest_q <= '0;
        end else begin
          cap_crd_q <= buf_crd_i[o];
          cap_crd_dest_q <= buf_crd_dest_i[o];
        end
      end

      csw_fab_cap #(
          .DEPTH  (OUT_DEPTH),
          .CAP    (OUT_QUEUE_CAP),
          .OUT_CAP(OUT_OUTPUT_CAP),
          .NUM_OUT(NUM_PORTS)
      ) u_cap (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .gnt_valid_i(gnt_valid),
          .gnt_cls_i  (gnt_cls),
          .gnt_out_i  (gnt_next),
          .gnt_len_i  (gnt_len),
          .crd_i      (cap_crd_q),
          .crd_out_i  (cap_crd_dest_q),
          .waiting_i  (out_waiting),
          .share_i    (share),
          .open_o     (queue_open[o])
      );
    end
  end else begin : g_no_cap
    assign queue_open = '1;

    logic unused_dest;
    always_comb begin
      unused_dest = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        unused_dest ^= ^buf_crd_dest_i[o];
      end
    end
  end

  // Offer of each (input, class, output): one of the output's waiting queues
  // with room downstream, round robin from the one after the last grant, aged
  // heads first. A message that completes in this cycle into an empty queue
  // is offered only when no waiting queue is, and joins the round robin from
  // its queue in the next cycle. That keeps the arrival, which comes late in
  // the cycle, off the round-robin pick.
  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_offer
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
        if (CANDS == 1) begin : g_direct
          // An output element offers each queue's head, or the completed
          // message when the queue is empty
          assign offered_arrival[i][c][o] = arrival_hit[i][c*NUM_DEST+o] &&
              !waiting[i][c*NUM_DEST+o];
          assign offer_hit[i][c][o] = 1'b1;

          always_comb begin
            req_dest[i][c][o] = DEST_W'(o);
            req_open[i][c][o] = offered_arrival[i][c][o] ? arrival[i] : req[i][c][o];
            req_open[i][c][o].valid = (req[i][c][o].valid || offered_arrival[i][c][o]) &&
                queue_open[o][c][o];
          end
        end else begin : g_pick
          localparam int unsigned BASE = (o / NUM_PLANES) * CANDS;
          localparam bit REACHED = (o % NUM_PLANES) == (i % NUM_PLANES);
          localparam int unsigned CAND_W = $clog2(CANDS);
          logic [CANDS-1:0] elig, elig_aged, after, sel, arrive_elig;
          logic [1:0][CANDS-1:0] level_sel;
          logic [1:0] level_any;
          logic [CAND_W-1:0] ptr_q;
          logic [DEST_W-1:0] arrive_dest;

          always_comb begin
            arrive_dest = DEST_W'(BASE);
            for (int unsigned k = 0; k < CANDS; k++) begin
              elig[k] = REACHED && waiting[i][c*NUM_DEST+BASE+k] && queue_open[o][c][k];
              elig_aged[k] = elig[k] && req[i][c][BASE+k].aged;
              after[k] = CAND_W'(k) > ptr_q;
              arrive_elig[k] = REACHED && arrival[i].valid && arrival_hit[i][c*NUM_DEST+BASE+k] &&
                  !waiting[i][c*NUM_DEST+BASE+k] && queue_open[o][c][k];
              arrive_dest |= arrive_elig[k] ? DEST_W'(k) : '0;
            end
          end

          for (genvar l = 0; l < 2; l++) begin : g_level
            logic [CANDS-1:0] level_req;
            logic [2*CANDS-1:0] wide_gnt;
            logic [CAND_W:0] wide_idx;

            assign level_req = (l == 0) ? elig_aged : elig;

            csw_prio_arb #(
                .N(2 * CANDS)
            ) u_pick (
                .req_i({level_req, level_req & after}),
                .gnt_o(wide_gnt),
                .idx_o(wide_idx),
                .any_o(level_any[l])
            );

            assign level_sel[l] = wide_gnt[CANDS-1:0] | wide_gnt[2*CANDS-1:CANDS];

            logic unused_idx;
            assign unused_idx = ^wide_idx;
          end

          always_comb begin
            sel = level_any[0] ? level_sel[0] : level_sel[1];
            req_open[i][c][o] = '0;
            req_dest[i][c][o] = DEST_W'(BASE);
            for (int unsigned k = 0; k < CANDS; k++) begin
              if (sel[k]) begin
                req_open[i][c][o] = req[i][c][BASE+k];
                req_dest[i][c][o] = DEST_W'(BASE + k);
              end
            end
            if (!level_any[1]) begin
              req_open[i][c][o] = arrival[i];
              req_dest[i][c][o] = arrive_dest;
            end
            req_open[i][c][o].valid = level_any[1] || arrive_elig != '0;
          end

          assign offered_arrival[i][c][o] = !level_any[1] && arrive_elig != '0;
          assign offer_hit[i][c][o] = level_any[1] ? sel : arrive_elig;

          always_ff @(posedge clk_i or negedge rst_ni) begin
            if (!rst_ni) begin
              ptr_q <= '0;
            end else if (gnt[i].valid && gnt[i].cls == cls_e'(c) && gnt[i].port == PORT_W'(o)) begin
              ptr_q <= CAND_W'(gnt_dest[i]);
            end
          end
        end
      end
    end

    // Granted queue, one-hot. Destination d is reached through one output
    // only, so its bit is the match of the grant's class and that output
    // with the offer's pick. The match settles in the allocator's request
    // stage. The same bit once the grant is won comes from the allocator's
    // one-hot grant of the class at that output, because the grant's valid
    // bit is the OR of those and would have to reach every queue of the
    // input.
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_hit_cls
      for (genvar d = 0; d < NUM_DEST; d++) begin : g_hit_dest
        localparam int unsigned OUT = (CANDS == 1) ? d :
            (d / NUM_PORTS) * NUM_PLANES + i % NUM_PLANES;
        localparam int unsigned CAND = (CANDS == 1) ? 0 : d % NUM_PORTS;

        assign gnt_hit[i][c*NUM_DEST+d] = gnt[i].cls == cls_e'(c) &&
            gnt[i].port == PORT_W'(OUT) && offer_hit[i][c][OUT][CAND];
        assign gnt_take[i][c*NUM_DEST+d] = gnt_voq[i][c][OUT] && offer_hit[i][c][OUT][CAND];
      end
    end

    // Destination of the granted queue
    always_comb begin
      gnt_dest[i] = '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (gnt[i].port == PORT_W'(o) && gnt[i].cls == cls_e'(c)) begin
            gnt_dest[i] = req_dest[i][c][o];
          end
        end
      end
    end

    `CSW_ASSERT(TagMatchesDest,
                in_meta_i[i].valid && in_meta_i[i].head |-> in_tag_i[i] == (
                    (CANDS == 1) ? TAG_W'(in_meta_i[i].dst_port) :
                    TAG_W'((int'(in_meta_i[i].dst_port) / NUM_PORTS) * NUM_PLANES + i % NUM_PLANES)))
  end

  // Crossing in the grant cycle. An output takes a crossing message only
  // when no read slot sends to it in this cycle, which the allocator's
  // schedule, made for a crossing one cycle after the grant, leaves free.
  // The flag of each input comes from registers, so the grant meets only
  // the match of its class and output here.
  logic [NUM_PORTS-1:0] out_used;

  always_comb begin
    out_used = '0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        out_used[o] |= slot_busy[i] && rd_out[i] == TAG_W'(o);
      end
    end
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      cross_free[i] = !out_used[rd_out[i]];
      crossing[i]   = 1'b0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          crossing[i] |= gnt[i].port == PORT_W'(o) && gnt[i].cls == cls_e'(c) &&
              offered_arrival[i][c][o];
        end
      end
      crossing[i] &= gnt[i].valid && arrival_cross[i];
    end
  end

  // Allocation
  csw_alloc #(
      .NUM_IN       (NUM_PORTS),
      .NUM_OUT      (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .BUF_DEPTH    (OUT_DEPTH),
      .BUF_REQ_KEEP (OUT_REQ_KEEP)
  ) u_alloc (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .req_i         (req_open),
      .gnt_o         (gnt),
      .gnt_voq_o     (gnt_voq),
      .buf_crd_i     (buf_crd_i),
      .class_weight_i(class_weight_i)
  );

  // Crossbar and output registers
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] sel;
  logic [NUM_PORTS-1:0] out_valid;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        sel[o][i] = rd_meta[i].valid && rd_out[i] == TAG_W'(o);
      end
      out_valid[o] = out_meta_o[o].valid;
    end
  end

  csw_xbar_reg #(
      .NUM_IN (NUM_PORTS),
      .NUM_OUT(NUM_PORTS),
      .FLIT_W (FLIT_W)
  ) u_xbar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (sel),
      .in_meta_i (rd_meta),
      .in_data_i (rd_data),
      .out_meta_o(out_meta_o),
      .out_data_o(out_data_o)
  );

  assign empty_o = &in_empty && out_valid == '0;

  // Checks
  `CSW_ASSERT_INIT(VcRange, VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS)

  // Every output link carries whole messages, header first
  for (genvar o = 0; o < NUM_PORTS; o++) begin : g_link_check
    logic open_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q <= 1'b0;
      end else if (out_meta_o[o].valid) begin
        open_q <= !out_meta_o[o].last;
      end
    end

    `CSW_ASSERT(HeaderOpensLink, out_meta_o[o].valid |-> out_meta_o[o].head == !open_q)
    `CSW_ASSERT(OpenLinkContinues, open_q |-> out_meta_o[o].valid)
  end

endmodule
