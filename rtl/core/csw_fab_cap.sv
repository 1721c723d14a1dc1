// Queue cap of one fabric link, kept by its sender
//
// The receiving element input buffer queues by (class, destination), and we
// count the flits each of those queues holds, from the grants on this link
// and the credits that name the queue. A queue is offered new messages only
// while the queues of its destination together hold fewer than OUT_CAP
// flits, so a destination that is blocked or oversubscribed leaves the rest
// of the buffer to the others, and while it holds fewer than its class's
// share of them (at most CAP). The share goes by the class weights among the
// classes that hold flits for the destination, so each class keeps flits for
// the later stages' class orders. A class counts there while it holds flits
// downstream or has a message waiting at the sender. The flags are
// registered and see a grant two cycles late.
`include "csw_assert.svh"

module csw_fab_cap
  import csw_pkg::*;
#(
    // Flits in the receiving buffer
    parameter  int unsigned DEPTH    = EBUF_DEPTH,
    // Flits one queue may hold before it is closed
    parameter  int unsigned CAP      = 12,
    // Flits the queues of one destination may hold together
    parameter  int unsigned OUT_CAP  = 20,
    // Destinations the receiving buffer queues by
    parameter  int unsigned NUM_OUT  = 8,
    localparam int unsigned OUT_W    = $clog2(NUM_OUT),
    localparam int unsigned NUM_SETS = 2 ** (NUM_CLASSES - 1),
    localparam int unsigned SHARE_W  = $clog2(CAP + 1)
) (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // Grant on this link
    input  logic                                                  gnt_valid_i,
    input  cls_e                                                  gnt_cls_i,
    input  logic     [      OUT_W-1:0]                            gnt_out_i,
    input  logic     [      LEN_W-1:0]                            gnt_len_i,
    // Flit freed in the receiving buffer, and its queue's destination
    input  buf_crd_t                                              crd_i,
    input  logic     [      OUT_W-1:0]                            crd_out_i,
    // Classes with a message waiting for each destination at the sender,
    // registered there
    input  logic     [NUM_CLASSES-1:0][ NUM_OUT-1:0]              waiting_i,
    // Share of each class by the set of other classes present
    // (csw_fab_share)
    input  logic     [NUM_CLASSES-1:0][NUM_SETS-1:0][SHARE_W-1:0] share_i,
    // Queue below its cap
    output logic     [NUM_CLASSES-1:0][ NUM_OUT-1:0]              open_o
);

  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  // Grant counted a cycle late
  logic charge_q;
  cls_e charge_cls_q;
  logic [OUT_W-1:0] charge_out_q;
  logic [CNT_W-1:0] charge_flits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      charge_q <= 1'b0;
      charge_cls_q <= CLS_REQ;
      charge_out_q <= '0;
      charge_flits_q <= '0;
    end else begin
      charge_q <= gnt_valid_i;
      charge_cls_q <= gnt_cls_i;
      charge_out_q <= gnt_out_i;
      charge_flits_q <= CNT_W'(gnt_len_i) + CNT_W'(1);
    end
  end

  // Flits held per queue
  logic [NUM_CLASSES-1:0][NUM_OUT-1:0][CNT_W-1:0] held_q, held_d;
  logic [NUM_OUT-1:0][CNT_W-1:0] out_held_q, out_held_d;
  logic [NUM_CLASSES-1:0][NUM_OUT-1:0] open_q, open_d;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      out_held_d[o] = out_held_q[o];
      if (charge_q && charge_out_q == OUT_W'(o)) begin
        out_held_d[o] += charge_flits_q;
      end
      if (crd_i.valid && crd_out_i == OUT_W'(o)) begin
        out_held_d[o] -= CNT_W'(1);
      end
    end
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        held_d[c][o] = held_q[c][o];
        if (charge_q && charge_cls_q == cls_e'(c) && charge_out_q == OUT_W'(o)) begin
          held_d[c][o] += charge_flits_q;
        end
        if (crd_i.valid && crd_i.cls == cls_e'(c) && crd_out_i == OUT_W'(o)) begin
          held_d[c][o] -= CNT_W'(1);
        end
      end
    end

    // Share of each class among the classes present for the destination. A
    // class also counts while it waits at the sender with nothing held
    // downstream. Otherwise a heavy class that drains fast leaves the light
    // ones shares as if it were gone, they fill OUT_CAP, and the heavy class
    // is then shut out by the port cap until they drain at their own slow
    // rate.
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      logic [NUM_CLASSES-1:0] present;
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        present[c] = held_d[c][o] != '0 || waiting_i[c][o];
      end
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        logic [NUM_CLASSES-2:0] others;
        for (int unsigned k = 0; k < NUM_CLASSES - 1; k++) begin
          others[k] = (k < c) ? present[k] : present[k+1];
        end
        open_d[c][o] = held_d[c][o] < CNT_W'(share_i[c][others]) && out_held_d[o] < CNT_W'(OUT_CAP);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
      out_held_q <= '0;
      open_q <= '1;
    end else begin
      held_q <= held_d;
      out_held_q <= out_held_d;
      open_q <= open_d;
    end
  end

  assign open_o = open_q;

  // The queue is known from the class and output alone
  logic unused_vc;
  assign unused_vc = ^crd_i.vc;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, CAP >= MAX_MSG_FLITS && OUT_CAP >= CAP && OUT_CAP < DEPTH)

  logic crd_owed;
  assign crd_owed = held_q[crd_i.cls][crd_out_i] != '0 ||
      (charge_q && charge_cls_q == crd_i.cls && charge_out_q == crd_out_i);

  `CSW_ASSERT(CreditOwed, crd_i.valid |-> crd_owed)

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
      `CSW_ASSERT(HeldInRange, held_q[c][o] <= out_held_q[o])
      `CSW_ASSERT(QueueBelowCap, open_q[c][o] |-> held_q[c][o] < CNT_W'(CAP))
    end
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out_check
    `CSW_ASSERT(OutputHeldInRange, out_held_q[o] <= CNT_W'(DEPTH))
  end

endmodule
