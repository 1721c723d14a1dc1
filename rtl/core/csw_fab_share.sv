// Class shares of the queue caps of one fabric element
//
// Where the queues of several classes fill the flits that the caps allow one
// egress port in an element buffer, each class may hold its weight's share of
// them, counted over the classes that hold flits for that port. The table
// gives that share for every class and every set of other classes present,
// and we refresh it one entry a cycle from the class weights, because the
// weights change only by a register write.
`include "csw_assert.svh"

module csw_fab_share
  import csw_pkg::*;
#(
    // Flits one queue may hold
    parameter  int unsigned CAP      = 12,
    // Flits the queues of one egress port may hold together
    parameter  int unsigned OUT_CAP  = 20,
    localparam int unsigned NUM_SETS = 2 ** (NUM_CLASSES - 1),
    localparam int unsigned SET_W    = NUM_CLASSES - 1,
    localparam int unsigned SHARE_W  = $clog2(CAP + 1)
) (
    input  logic                                                       clk_i,
    input  logic                                                       rst_ni,
    input  class_weight_t                                              weight_i,
    // Share of class c while the other classes in set s hold flits. Bit j of
    // s stands for the j-th class other than c, in class order.
    output logic          [NUM_CLASSES-1:0][NUM_SETS-1:0][SHARE_W-1:0] share_o
);

  localparam int unsigned ENTRY_W = $clog2(NUM_CLASSES * NUM_SETS);
  localparam int unsigned SUM_W = $clog2(NUM_CLASSES * (2 ** CLASS_WEIGHT_W) + 1);
  localparam int unsigned PROD_MAX = ((CAP * NUM_CLASSES > OUT_CAP) ? CAP * NUM_CLASSES : OUT_CAP) *
      (2 ** CLASS_WEIGHT_W);
  localparam int unsigned PROD_W = $clog2(PROD_MAX + 1);

  typedef logic [NUM_CLASSES-1:0][NUM_SETS-1:0][SHARE_W-1:0] share_table_t;

  // A weight of 0 counts as 1
  function automatic logic [CLASS_WEIGHT_W-1:0] counted(logic [CLASS_WEIGHT_W-1:0] weight);
    return (weight == '0) ? CLASS_WEIGHT_W'(1) : weight;
  endfunction

  // Weights of class c and of c with the set s
  function automatic logic [SUM_W-1:0] set_sum(class_weight_t weight, int unsigned c,
                                               logic [SET_W-1:0] s);
    logic [SUM_W-1:0] sum;
    sum = SUM_W'(counted(weight[c]));
    for (int unsigned k = 0; k < NUM_CLASSES; k++) begin
      if (k < c && s[k]) begin
        sum += SUM_W'(counted(weight[k]));
      end else if (k > c && s[k-1]) begin
        sum += SUM_W'(counted(weight[k]));
      end
    end
    return sum;
  endfunction

  // The share is the largest n up to CAP with n * sum <= OUT_CAP * own, at
  // least 1
  function automatic logic [SHARE_W-1:0] share_of(logic [CLASS_WEIGHT_W-1:0] own,
                                                  logic [SUM_W-1:0] sum);
    logic [SHARE_W-1:0] share;
    share = SHARE_W'(1);
    for (int unsigned n = 2; n <= CAP; n++) begin
      if (PROD_W'(n) * PROD_W'(sum) <= PROD_W'(OUT_CAP) * PROD_W'(own)) begin
        share = SHARE_W'(n);
      end
    end
    return share;
  endfunction

  function automatic share_table_t table_of(class_weight_t weight);
    share_table_t shares;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        shares[c][s] = share_of(counted(weight[c]), set_sum(weight, c, SET_W'(s)));
      end
    end
    return shares;
  endfunction

  // Entry being refreshed: its own weight and the sum over its set, then its
  // share a cycle later
  logic [ENTRY_W-1:0] entry_q, write_entry_q;
  logic [CLASS_WEIGHT_W-1:0] own_q;
  logic [SUM_W-1:0] sum_q;
  logic [CLS_W-1:0] entry_cls;
  logic [SET_W-1:0] entry_set;

  assign entry_cls = entry_q[ENTRY_W-1:SET_W];
  assign entry_set = entry_q[SET_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
      write_entry_q <= '0;
      own_q <= counted(CSR_CTRL_RESET.class_weight[0]);
      sum_q <= set_sum(CSR_CTRL_RESET.class_weight, 0, '0);
    end else begin
      entry_q <= entry_q + ENTRY_W'(1);
      write_entry_q <= entry_q;
      own_q <= counted(weight_i[entry_cls]);
      sum_q <= set_sum(weight_i, int'(entry_cls), entry_set);
    end
  end

  // Table
  share_table_t share_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      share_q <= table_of(CSR_CTRL_RESET.class_weight);
    end else begin
      share_q[write_entry_q[ENTRY_W-1:SET_W]][write_entry_q[SET_W-1:0]] <= share_of(own_q, sum_q);
    end
  end

  assign share_o = share_q;

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, CAP >= 1 && OUT_CAP >= CAP && 2 ** ENTRY_W == NUM_CLASSES * NUM_SETS)

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_check
    for (genvar s = 0; s < NUM_SETS; s++) begin : g_set
      `CSW_ASSERT(ShareInRange, share_q[c][s] >= SHARE_W'(1) && share_q[c][s] <= SHARE_W'(CAP))
    end
  end

endmodule
