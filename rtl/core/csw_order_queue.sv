// Queues of ordered messages waiting for a tracker entry, one per class
//
// Each queue is a list of whole messages linked through the message-next
// pointers of the buffer. The head's key, length and VC are kept in flops, so
// the release decision does not sit behind a lookup in the slot arrays. On a
// pop the next head is looked up and loaded in the same cycle.
`include "csw_assert.svh"

module csw_order_queue
  import csw_pkg::*;
#(
    localparam int unsigned NUM_QUEUES = 2
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    // message appended, class bit 0 for request and 1 for data
    input  logic                  app_valid_i,
    input  logic                  app_data_i,
    input  logic [IBUF_PTR_W-1:0] app_slot_i,
    input  logic [  DOMAIN_W-1:0] app_domain_i,
    input  logic [    NODE_W-1:0] app_dst_id_i,
    input  logic [     LEN_W-1:0] app_len_i,
    input  logic [      VC_W-1:0] app_vc_i,
    // message lists and facts of the buffer
    input  logic [IBUF_PTR_W-1:0] msg_next_i   [IBUF_DEPTH],
    input  logic [  DOMAIN_W-1:0] msg_domain_i [IBUF_DEPTH],
    input  logic [    NODE_W-1:0] msg_dst_id_i [IBUF_DEPTH],
    input  logic [     LEN_W-1:0] msg_len_i    [IBUF_DEPTH],
    input  logic [      VC_W-1:0] msg_vc_i     [IBUF_DEPTH],
    output logic                  next_we_o,
    output logic [IBUF_PTR_W-1:0] next_idx_o,
    output logic [IBUF_PTR_W-1:0] next_val_o,
    // heads
    input  logic [NUM_QUEUES-1:0] pop_i,
    output logic [NUM_QUEUES-1:0] valid_o,
    output logic [IBUF_PTR_W-1:0] head_slot_o  [NUM_QUEUES],
    output logic [  DOMAIN_W-1:0] head_domain_o[NUM_QUEUES],
    output logic [    NODE_W-1:0] head_dst_id_o[NUM_QUEUES],
    output logic [     LEN_W-1:0] head_len_o   [NUM_QUEUES],
    output logic [      VC_W-1:0] head_vc_o    [NUM_QUEUES]
);

  logic valid_d[NUM_QUEUES], valid_q[NUM_QUEUES];
  logic [IBUF_PTR_W-1:0] head_d[NUM_QUEUES], head_q[NUM_QUEUES];
  logic [IBUF_PTR_W-1:0] tail_d[NUM_QUEUES], tail_q[NUM_QUEUES];
  logic [DOMAIN_W-1:0] domain_d[NUM_QUEUES], domain_q[NUM_QUEUES];
  logic [NODE_W-1:0] dst_id_d[NUM_QUEUES], dst_id_q[NUM_QUEUES];
  logic [LEN_W-1:0] len_d[NUM_QUEUES], len_q[NUM_QUEUES];
  logic [VC_W-1:0] vc_d[NUM_QUEUES], vc_q[NUM_QUEUES];

  for (genvar c = 0; c < NUM_QUEUES; c++) begin : g_queue
    logic append;
    logic [IBUF_PTR_W-1:0] next;

    assign append = app_valid_i && app_data_i == 1'(c);
    assign next   = msg_next_i[head_q[c]];

    always_comb begin
      valid_d[c] = valid_q[c];
      head_d[c] = head_q[c];
      tail_d[c] = append ? app_slot_i : tail_q[c];
      domain_d[c] = domain_q[c];
      dst_id_d[c] = dst_id_q[c];
      len_d[c] = len_q[c];
      vc_d[c] = vc_q[c];

      if ((pop_i[c] && head_q[c] == tail_q[c]) || !valid_q[c]) begin
        // Empty after this cycle unless the appended message becomes the head
        valid_d[c] = append;
        head_d[c] = app_slot_i;
        domain_d[c] = app_domain_i;
        dst_id_d[c] = app_dst_id_i;
        len_d[c] = app_len_i;
        vc_d[c] = app_vc_i;
      end else if (pop_i[c]) begin
        head_d[c] = next;
        domain_d[c] = msg_domain_i[next];
        dst_id_d[c] = msg_dst_id_i[next];
        len_d[c] = msg_len_i[next];
        vc_d[c] = msg_vc_i[next];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[c] <= 1'b0;
        head_q[c] <= '0;
        tail_q[c] <= '0;
        domain_q[c] <= '0;
        dst_id_q[c] <= '0;
        len_q[c] <= '0;
        vc_q[c] <= '0;
      end else begin
        valid_q[c] <= valid_d[c];
        head_q[c] <= head_d[c];
        tail_q[c] <= tail_d[c];
        domain_q[c] <= domain_d[c];
        dst_id_q[c] <= dst_id_d[c];
        len_q[c] <= len_d[c];
        vc_q[c] <= vc_d[c];
      end
    end

    assign valid_o[c] = valid_q[c];
    assign head_slot_o[c] = head_q[c];
    assign head_domain_o[c] = domain_q[c];
    assign head_dst_id_o[c] = dst_id_q[c];
    assign head_len_o[c] = len_q[c];
    assign head_vc_o[c] = vc_q[c];

    `CSW_ASSERT(PopNonEmpty, pop_i[c] |-> valid_q[c])
  end

  // Link behind the old tail
  always_comb begin
    next_we_o  = 1'b0;
    next_idx_o = '0;
    for (int unsigned c = 0; c < NUM_QUEUES; c++) begin
      if (app_valid_i && app_data_i == 1'(c)) begin
        // A tail popped in this cycle has left the list
        next_we_o  = valid_q[c] && !(pop_i[c] && head_q[c] == tail_q[c]);
        next_idx_o = tail_q[c];
      end
    end
  end
  assign next_val_o = app_slot_i;

  // Checks
  `CSW_ASSERT(AppendKnown, !$isunknown({app_valid_i, pop_i}))

endmodule
