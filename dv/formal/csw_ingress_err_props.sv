// Checks of the error queue's header reads inside csw_ingress, which the M11
// equivalence proof takes as its rules
//
// We follow which buffer slots hold a message's first flit as their last
// stored flit, and which slots each error list holds. A job names such a
// slot, no flit is stored into a listed slot, and a list's next head is
// another slot of that list, so the queue reads only headers from its copy.
module csw_ingress_err_props
  import csw_pkg::*;
#(
    localparam int unsigned NUM_LISTS = 2,
    localparam int unsigned RX_LIST   = 0,
    localparam int unsigned TMO_LIST  = 1
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  store_i,
    input logic                  store_head_i,
    input logic [IBUF_PTR_W-1:0] store_slot_i,
    input logic                  rx_job_valid_i,
    input logic [IBUF_PTR_W-1:0] rx_job_slot_i,
    input logic                  tmo_job_valid_i,
    input logic [IBUF_PTR_W-1:0] tmo_job_slot_i,
    input logic [IBUF_PTR_W-1:0] msg_next_i     [IBUF_DEPTH],
    input logic                  list_pop_i     [ NUM_LISTS],
    input logic [IBUF_PTR_W-1:0] list_head_i    [ NUM_LISTS],
    input logic [IBUF_PTR_W-1:0] list_tail_i    [ NUM_LISTS]
);

  // Slots whose last stored flit is a header
  logic [IBUF_DEPTH-1:0] holds_head_d, holds_head_q;

  always_comb begin
    holds_head_d = holds_head_q;
    if (store_i) begin
      holds_head_d[store_slot_i] = store_head_i;
    end
  end

  // Slots that each list holds
  logic [NUM_LISTS-1:0][IBUF_DEPTH-1:0] listed_d, listed_q;

  always_comb begin
    listed_d = listed_q;
    for (int unsigned l = 0; l < NUM_LISTS; l++) begin
      if (list_pop_i[l]) begin
        listed_d[l][list_head_i[l]] = 1'b0;
      end
    end
    if (rx_job_valid_i) begin
      listed_d[RX_LIST][rx_job_slot_i] = 1'b1;
    end
    if (tmo_job_valid_i) begin
      listed_d[TMO_LIST][tmo_job_slot_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      holds_head_q <= '0;
      listed_q     <= '0;
    end else begin
      holds_head_q <= holds_head_d;
      listed_q     <= listed_d;
    end
  end

  // Next heads
  logic next_listed;

  always_comb begin
    next_listed = 1'b1;
    for (int unsigned l = 0; l < NUM_LISTS; l++) begin
      if (list_pop_i[l] && list_head_i[l] != list_tail_i[l]) begin
        next_listed &= listed_q[l][msg_next_i[list_head_i[l]]] &&
            msg_next_i[list_head_i[l]] != list_head_i[l];
      end
    end
  end

  HeadStored :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_head_i || store_i);
  JobsHoldHeads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!rx_job_valid_i || holds_head_d[rx_job_slot_i]) &&
      (!tmo_job_valid_i || holds_head_d[tmo_job_slot_i]));
  StoreNotListed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !store_i || (!listed_q[RX_LIST][store_slot_i] && !listed_q[TMO_LIST][store_slot_i]));
  NextListed : assert property (@(posedge clk_i) disable iff (!rst_ni) next_listed);

endmodule
