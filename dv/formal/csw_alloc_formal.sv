// Proof wrapper of csw_alloc
//
// Heads are free within the ingress contract: only data heads carry payload,
// at most MAX_PAYLOAD_FLITS, and an ordered head names a VC of its class.
// Freed egress-buffer flits are free too, because the checked properties do
// not depend on the room flags. Reset comes in the first cycle and whenever
// the inputs ask for it. With RESERVE_BOUND set, the waiting bound of aged
// pairs is checked too, on the allocator's own busy and room terms. With
// GNT_REG the properties look at the grant of the cycle inside the
// allocator, and the grant port must give it a cycle later.
module csw_alloc_formal
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN = 2,
    parameter int unsigned NUM_OUT = 2,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter bit RESERVE_BOUND = 1'b0,
    parameter bit GNT_REG = 1'b0
) (
    input logic       clk_i,
    input logic       reset_i,
    input alloc_req_t head_i[NUM_IN][NUM_CLASSES][NUM_OUT],
    input buf_crd_t   buf_crd_i[NUM_OUT]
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
          end else if (32'(head_i[i][c][o].len) > MAX_PAYLOAD_FLITS) begin
            req[i][c][o].len = LEN_W'(MAX_PAYLOAD_FLITS);
          end
          if (32'(head_i[i][c][o].vc) >= VCS_PER_CLASS) begin
            req[i][c][o].vc = '0;
          end
        end
      end
    end
  end

  alloc_gnt_t gnt[NUM_IN];
  alloc_gnt_t gnt_port[NUM_IN];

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
      .buf_crd_i(buf_crd_i)
  );

  assign gnt = u_alloc.gnt;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_port
    if (GNT_REG) begin : g_reg
      GrantPortRegistered :
      assert property (@(posedge clk_i) disable iff (!rst_n) gnt_port[i] == $past(gnt[i]));
      GrantPortAfterReset :
      assert property (@(posedge clk_i) !$past(rst_n) |-> !gnt_port[i].valid);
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
      .req_i (req),
      .gnt_o (gnt)
  );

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
