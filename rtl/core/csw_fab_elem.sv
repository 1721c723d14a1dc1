// Buffered 8x8 crossbar element of the multistage fabric
//
// Each input has its own buffer queued by (class, output), and the
// element allocator matches whole messages to outputs with the same rules as
// the flat fabric: class priority, round robin, the age override, and a
// whole message charged against the downstream buffer at grant. A message
// arrives with its output in in_tag_i, is granted in its tail's arrival cycle
// at the earliest, and crosses the crossbar in the next cycle into the output
// register, so an idle element adds two cycles.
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
    // Flits one (class, output) queue of a downstream element buffer may
    // hold (0 where the outputs feed egress buffers), and the queues of one
    // output together
    parameter int unsigned OUT_QUEUE_CAP = 0,
    parameter int unsigned OUT_OUTPUT_CAP = 20,
    localparam int unsigned NUM_PORTS = 8,
    localparam int unsigned TAG_W = 3
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic      [       7:0] age_limit_i,
    input  logic                   tick_i,
    // Inputs from the upstream stage
    input  fab_meta_t              in_meta_i    [NUM_PORTS],
    input  logic      [FLIT_W-1:0] in_data_i    [NUM_PORTS],
    input  logic      [ TAG_W-1:0] in_tag_i     [NUM_PORTS],
    output buf_crd_t               crd_o        [NUM_PORTS],
    output logic      [ TAG_W-1:0] crd_out_o    [NUM_PORTS],
    // Outputs to the downstream stage
    output fab_meta_t              out_meta_o   [NUM_PORTS],
    output logic      [FLIT_W-1:0] out_data_o   [NUM_PORTS],
    input  buf_crd_t               buf_crd_i    [NUM_PORTS],
    input  logic      [ TAG_W-1:0] buf_crd_out_i[NUM_PORTS],
    // Holds no flit
    output logic                   empty_o
);

  // Input buffers
  alloc_req_t req[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  alloc_req_t req_open[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  logic [TAG_W-1:0] req_next[NUM_PORTS][NUM_CLASSES][NUM_PORTS];
  alloc_gnt_t gnt[NUM_PORTS];
  fab_meta_t rd_meta[NUM_PORTS];
  logic [FLIT_W-1:0] rd_data[NUM_PORTS];
  logic [TAG_W-1:0] rd_out[NUM_PORTS];
  logic [NUM_PORTS-1:0] in_empty;

  for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
    csw_fab_in #(
        .FLIT_W(FLIT_W),
        .DEPTH (BUF_DEPTH)
    ) u_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .age_limit_i(age_limit_i),
        .tick_i     (tick_i),
        .in_meta_i  (in_meta_i[i]),
        .in_data_i  (in_data_i[i]),
        .in_tag_i   (in_tag_i[i]),
        .crd_o      (crd_o[i]),
        .crd_out_o  (crd_out_o[i]),
        .req_o      (req[i]),
        .req_next_o (req_next[i]),
        .gnt_i      (gnt[i]),
        .rd_meta_o  (rd_meta[i]),
        .rd_data_o  (rd_data[i]),
        .rd_out_o   (rd_out[i]),
        .empty_o    (in_empty[i])
    );
  end

  // Queue caps of the downstream element buffers. A head is offered only
  // while its queue there is below the cap.
  if (OUT_QUEUE_CAP != 0) begin : g_cap
    for (genvar o = 0; o < NUM_PORTS; o++) begin : g_out
      logic gnt_valid;
      cls_e gnt_cls;
      logic [TAG_W-1:0] gnt_next;
      logic [LEN_W-1:0] gnt_len;
      logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] queue_open;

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
            gnt_next |= req_next[i][gnt[i].cls][o];
            gnt_len |= req[i][gnt[i].cls][o].len;
          end
        end
        gnt_cls = cls_e'(cls);
      end

      csw_fab_cap #(
          .DEPTH  (OUT_DEPTH),
          .CAP    (OUT_QUEUE_CAP),
          .OUT_CAP(OUT_OUTPUT_CAP)
      ) u_cap (
          .clk_i      (clk_i),
          .rst_ni     (rst_ni),
          .gnt_valid_i(gnt_valid),
          .gnt_cls_i  (gnt_cls),
          .gnt_out_i  (gnt_next),
          .gnt_len_i  (gnt_len),
          .crd_i      (buf_crd_i[o]),
          .crd_out_i  (buf_crd_out_i[o]),
          .open_o     (queue_open)
      );

      for (genvar i = 0; i < NUM_PORTS; i++) begin : g_in
        for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
          always_comb begin
            req_open[i][c][o] = req[i][c][o];
            req_open[i][c][o].valid = req[i][c][o].valid && queue_open[c][req_next[i][c][o]];
          end
        end
      end
    end
  end else begin : g_no_cap
    assign req_open = req;

    logic unused_next;
    always_comb begin
      unused_next = 1'b0;
      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned o = 0; o < NUM_PORTS; o++) begin
            unused_next ^= ^req_next[i][c][o];
          end
        end
      end
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        unused_next ^= ^buf_crd_out_i[o];
      end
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
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_open),
      .gnt_o    (gnt),
      .buf_crd_i(buf_crd_i)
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
