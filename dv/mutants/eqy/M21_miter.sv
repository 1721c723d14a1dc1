// Miter of the ordered-message wait queues against their M21 copy
//
// Both copies get the same inputs under the contract of the ordering route
// (a queue is popped only while it holds a message) and start from reset,
// which is held in the first cycle only. Every output must agree, except the
// link index, which the ingress reads only with its write enable.

module csw_order_queue_miter
  import csw_pkg::*;
(
    input logic                  clk_i,
    input logic                  app_valid_i,
    input logic                  app_data_i,
    input logic [IBUF_PTR_W-1:0] app_slot_i,
    input logic [  DOMAIN_W-1:0] app_domain_i,
    input logic [    NODE_W-1:0] app_dst_id_i,
    input logic [     LEN_W-1:0] app_len_i,
    input logic [      VC_W-1:0] app_vc_i,
    input logic [IBUF_PTR_W-1:0] msg_next_i  [IBUF_DEPTH],
    input logic [  DOMAIN_W-1:0] msg_domain_i[IBUF_DEPTH],
    input logic [    NODE_W-1:0] msg_dst_id_i[IBUF_DEPTH],
    input logic [     LEN_W-1:0] msg_len_i   [IBUF_DEPTH],
    input logic [      VC_W-1:0] msg_vc_i    [IBUF_DEPTH],
    input logic [           1:0] pop_i
);

  localparam int unsigned NUM_QUEUES = 2;

  // Reset in the first cycle. It is a register rather than an assumption,
  // so both copies start from one state by construction.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  typedef struct packed {
    logic                  next_we;
    logic [IBUF_PTR_W-1:0] next_idx;
    logic [IBUF_PTR_W-1:0] next_val;
    logic [NUM_QUEUES-1:0] valid;
  } side_t;

  side_t gold, gate;
  logic [IBUF_PTR_W-1:0] gold_slot[NUM_QUEUES], gate_slot[NUM_QUEUES];
  logic [DOMAIN_W-1:0] gold_domain[NUM_QUEUES], gate_domain[NUM_QUEUES];
  logic [NODE_W-1:0] gold_dst_id[NUM_QUEUES], gate_dst_id[NUM_QUEUES];
  logic [LEN_W-1:0] gold_len[NUM_QUEUES], gate_len[NUM_QUEUES];
  logic [VC_W-1:0] gold_vc[NUM_QUEUES], gate_vc[NUM_QUEUES];

  csw_order_queue_gold u_gold (
      .clk_i        (clk_i),
      .rst_ni       (started_q),
      .app_valid_i  (app_valid_i),
      .app_data_i   (app_data_i),
      .app_slot_i   (app_slot_i),
      .app_domain_i (app_domain_i),
      .app_dst_id_i (app_dst_id_i),
      .app_len_i    (app_len_i),
      .app_vc_i     (app_vc_i),
      .msg_next_i   (msg_next_i),
      .msg_domain_i (msg_domain_i),
      .msg_dst_id_i (msg_dst_id_i),
      .msg_len_i    (msg_len_i),
      .msg_vc_i     (msg_vc_i),
      .next_we_o    (gold.next_we),
      .next_idx_o   (gold.next_idx),
      .next_val_o   (gold.next_val),
      .pop_i        (pop_i),
      .valid_o      (gold.valid),
      .head_slot_o  (gold_slot),
      .head_domain_o(gold_domain),
      .head_dst_id_o(gold_dst_id),
      .head_len_o   (gold_len),
      .head_vc_o    (gold_vc)
  );

  csw_order_queue_gate u_gate (
      .clk_i        (clk_i),
      .rst_ni       (started_q),
      .app_valid_i  (app_valid_i),
      .app_data_i   (app_data_i),
      .app_slot_i   (app_slot_i),
      .app_domain_i (app_domain_i),
      .app_dst_id_i (app_dst_id_i),
      .app_len_i    (app_len_i),
      .app_vc_i     (app_vc_i),
      .msg_next_i   (msg_next_i),
      .msg_domain_i (msg_domain_i),
      .msg_dst_id_i (msg_dst_id_i),
      .msg_len_i    (msg_len_i),
      .msg_vc_i     (msg_vc_i),
      .next_we_o    (gate.next_we),
      .next_idx_o   (gate.next_idx),
      .next_val_o   (gate.next_val),
      .pop_i        (pop_i),
      .valid_o      (gate.valid),
      .head_slot_o  (gate_slot),
      .head_domain_o(gate_domain),
      .head_dst_id_o(gate_dst_id),
      .head_len_o   (gate_len),
      .head_vc_o    (gate_vc)
  );

  // Contract of the ordering route
  always_comb begin
    assume ((pop_i & ~gold.valid) == '0);
  end

  // Outputs agree
  logic heads_match;

  always_comb begin
    heads_match = 1'b1;
    for (int unsigned c = 0; c < NUM_QUEUES; c++) begin
      heads_match &= gold_slot[c] == gate_slot[c] && gold_domain[c] == gate_domain[c] &&
          gold_dst_id[c] == gate_dst_id[c] && gold_len[c] == gate_len[c] &&
          gold_vc[c] == gate_vc[c];
    end
  end

  always_comb begin
    if (started_q) begin
      assert (gold.valid == gate.valid);
      assert (heads_match);
      assert (gold.next_we == gate.next_we);
      assert (!gold.next_we || gold.next_idx == gate.next_idx);
      assert (gold.next_val == gate.next_val);
    end
  end

endmodule
