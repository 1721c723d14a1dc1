// Proof wrapper of csw_alloc
//
// Heads are free within the ingress contract: only data heads carry payload,
// at most MAX_PAYLOAD_FLITS, and an ordered head names a VC of its class. The
// same holds for the second message each queue offers beside its head. The
// properties look at the heads as the allocator takes them, with the second
// in place of a head granted in the cycle before.
// Freed egress-buffer flits are free too, because the checked properties do
// not depend on the room flags. Reset comes in the first cycle and whenever
// the inputs ask for it. With TURNS set, the aged classes of every pair
// must take turns. With RESERVE_BOUND set, the waiting bound of aged pairs
// is checked too, on the allocator's own busy and room terms. With
// GNT_REG the properties look at the grant of the cycle inside the
// allocator, and the grant port must give it a cycle later.
module csw_alloc_formal
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN = 2,
    parameter int unsigned NUM_OUT = 2,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter bit RESERVE_BOUND = 1'b0,
    parameter bit TURNS = 1'b0,
    parameter bit GNT_REG = 1'b0
) (
    input logic       clk_i,
    input logic       reset_i,
    input alloc_req_t    head_i        [NUM_IN][NUM_CLASSES][NUM_OUT],
    input buf_crd_t      buf_crd_i     [NUM_OUT],
    input class_weight_t class_weight_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  alloc_req_t req[NUM_IN][NUM_CLASSES][NUM_OUT];

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        for (int unsigned o = 0; o < NUM_OUT; o++) begin
          req[i][c][o] = head_i[i][c][o];
          if (c != int'(CLS_DAT)) begin
            req[i][c][o].len = '0;
            req[i][c][o].next_len = '0;
          end else begin
            if (32'(head_i[i][c][o].len) > MAX_PAYLOAD_FLITS) begin
              req[i][c][o].len = LEN_W'(MAX_PAYLOAD_FLITS);
            end
            if (32'(head_i[i][c][o].next_len) > MAX_PAYLOAD_FLITS) begin
              req[i][c][o].next_len = LEN_W'(MAX_PAYLOAD_FLITS);
            end
          end
          if (32'(head_i[i][c][o].vc) >= VCS_PER_CLASS) begin
            req[i][c][o].vc = '0;
          end
          if (32'(head_i[i][c][o].next_vc) >= VCS_PER_CLASS) begin
            req[i][c][o].next_vc = '0;
          end
        end
      end
    end
  end

  alloc_gnt_t gnt[NUM_IN];
  alloc_gnt_t gnt_port[NUM_IN];
  logic gnt_voq[NUM_IN][NUM_CLASSES][NUM_OUT];

  csw_alloc #(
      .NUM_IN       (NUM_IN),
      .NUM_OUT      (NUM_OUT),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .GNT_REG      (GNT_REG)
  ) u_alloc (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .req_i    (req),
      .gnt_o    (gnt_port),
      .gnt_voq_o(gnt_voq),
      .buf_crd_i(buf_crd_i),
      .class_weight_i(class_weight_i)
  );

  assign gnt = u_alloc.gnt;

  // Reset and grant of the cycle before
  logic rst_n_q = 1'b0;
  alloc_gnt_t gnt_q[NUM_IN];

  always_ff @(posedge clk_i) begin
    rst_n_q <= rst_n;
    gnt_q   <= gnt;
  end

  for (genvar i = 0; i < NUM_IN; i++) begin : g_port
    // The one-hot queue beside the grant names the granted queue
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
      for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
        GrantVoqOneHot :
        assert property (@(posedge clk_i) gnt_voq[i][c][o] == (gnt_port[i].valid &&
                         gnt_port[i].cls == cls_e'(c) && gnt_port[i].port == PORT_W'(o)));
      end
    end

    if (GNT_REG) begin : g_reg
      GrantPortRegistered :
      assert property (@(posedge clk_i) !rst_n_q || !rst_n || gnt_port[i].valid == gnt_q[i].valid &&
                       (!gnt_q[i].valid || gnt_port[i] == gnt_q[i]));
      GrantPortAfterReset :
      assert property (@(posedge clk_i) rst_n_q || !gnt_port[i].valid);
      // The head granted in the cycle before is not granted again: a grant
      // of the same queue takes its second message
      logic regrant;

      always_comb begin
        regrant = 1'b0;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned o = 0; o < NUM_OUT; o++) begin
            if (gnt[i].valid && gnt_q[i].valid && gnt[i].cls == cls_e'(c) &&
                gnt_q[i].cls == cls_e'(c) && gnt[i].port == PORT_W'(o) &&
                gnt_q[i].port == PORT_W'(o)) begin
              regrant = !req[i][c][o].next_valid;
            end
          end
        end
      end

      GrantNotRepeated :
      assert property (@(posedge clk_i) !rst_n_q || !rst_n || !regrant);
    end else begin : g_comb
      GrantPortNow :
      assert property (@(posedge clk_i) gnt_port[i] == gnt[i]);
    end
  end

  csw_alloc_props #(
      .NUM_IN       (NUM_IN),
      .NUM_OUT      (NUM_OUT),
      .VCS_PER_CLASS(VCS_PER_CLASS)
  ) u_props (
      .clk_i (clk_i),
      .rst_ni(rst_n),
      .req_i (u_alloc.head),
      .gnt_o (gnt)
  );

  // With the registered grant a message granted in cycle g crosses in cycles
  // g+1 to g+1+len if fast, otherwise g+2 to g+2+len. Counted from the cycle
  // after a grant, an input or output may still stream in the next len+1
  // cycles, and a new message must start after them: a fast one needs none
  // left, any other at most one.
  if (GNT_REG) begin : g_streams
    logic [NUM_IN-1:0][LEN_W:0] in_occ_q;
    logic [NUM_OUT-1:0][LEN_W:0] out_occ_q;
    logic [NUM_IN-1:0][LEN_W-1:0] gnt_len;

    always_comb begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        gnt_len[i] = '0;
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          for (int unsigned o = 0; o < NUM_OUT; o++) begin
            if (gnt[i].valid && gnt[i].cls == cls_e'(c) && gnt[i].port == PORT_W'(o)) begin
              gnt_len[i] = u_alloc.head[i][c][o].len;
            end
          end
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_n) begin
      if (!rst_n) begin
        in_occ_q  <= '0;
        out_occ_q <= '0;
      end else begin
        for (int unsigned i = 0; i < NUM_IN; i++) begin
          in_occ_q[i] <= gnt[i].valid ? (LEN_W + 1)'(gnt_len[i]) + 1'b1 :
              (in_occ_q[i] != '0) ? in_occ_q[i] - 1'b1 : '0;
        end
        for (int unsigned o = 0; o < NUM_OUT; o++) begin
          logic granted;
          logic [LEN_W:0] len;
          granted = 1'b0;
          len = '0;
          for (int unsigned i = 0; i < NUM_IN; i++) begin
            if (gnt[i].valid && gnt[i].port == PORT_W'(o)) begin
              granted = 1'b1;
              len = (LEN_W + 1)'(gnt_len[i]);
            end
          end
          out_occ_q[o] <= granted ? len + 1'b1 : (out_occ_q[o] != '0) ? out_occ_q[o] - 1'b1 : '0;
        end
      end
    end

    for (genvar i = 0; i < NUM_IN; i++) begin : g_in
      InputStreamsApart :
      assert property (@(posedge clk_i) disable iff (!rst_n)
                       !gnt[i].valid || in_occ_q[i] <= (LEN_W + 1)'(!gnt[i].fast));
      OutputStreamsApart :
      assert property (@(posedge clk_i) disable iff (!rst_n)
                       !gnt[i].valid || 32'(gnt[i].port) >= NUM_OUT ||
                       out_occ_q[gnt[i].port] <= (LEN_W + 1)'(!gnt[i].fast));
    end
  end

  if (TURNS) begin : g_turns
    csw_alloc_turn_props #(
        .NUM_IN (NUM_IN),
        .NUM_OUT(NUM_OUT)
    ) u_turn_props (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .out_gnt_i  (u_alloc.out_gnt),
        .fits_aged_i(u_alloc.fits_aged),
        .pair_cls_i (u_alloc.pair_cls)
    );
  end

  if (RESERVE_BOUND) begin : g_reserve
    csw_alloc_reserve_props #(
        .NUM_IN (NUM_IN),
        .NUM_OUT(NUM_OUT)
    ) u_reserve_props (
        .clk_i      (clk_i),
        .rst_ni     (rst_n),
        .gnt_o      (gnt),
        .aged_head_i(u_alloc.aged_head),
        .aged_room_i(u_alloc.aged_room),
        .out_busy_i (u_alloc.out_busy_q)
    );
  end

endmodule
