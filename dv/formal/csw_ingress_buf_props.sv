// Checks of the ingress buffer's slots that the proofs and the simulator share
//
// We keep our own set of the slots in use, from the stores and the frees at
// the ports. A flit is stored only into a slot outside that set, every free
// (fabric read, including a head flit sent from the read register in the
// cycle of a fast grant, error queue, slice operations, link drop) names a
// slot in it,
// no two frees name one slot in a cycle, and the buffer's free mask is the
// complement of the set. Each slot is thus freed exactly once per store. The
// frees are also counted per rx VC exactly as the credit return reports them.
module csw_ingress_buf_props
  import csw_pkg::*;
#(
    parameter  int unsigned VCS_PER_CLASS = 2,
    localparam int unsigned NUM_VCS       = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W      = $clog2(NUM_VCS),
    localparam int unsigned INC_W         = 4
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic                                link_up_i,
    input logic [  VC_IDX_W-1:0]               rx_vc_i,
    input logic                                store_i,
    input logic                                drop_credit_i,
    input logic [IBUF_PTR_W-1:0]               alloc_slot_o,
    input logic                                err_free_valid_i,
    input logic [IBUF_PTR_W-1:0]               err_free_slot_i,
    input logic                                coh_free_valid_i,
    input logic [IBUF_PTR_W-1:0]               coh_free_slot_i,
    input logic                                coh_drop_valid_i,
    input logic [IBUF_PTR_W-1:0]               coh_drop_slot_i,
    input logic [   NUM_VCS-1:0][   INC_W-1:0] free_inc_o,
    input logic                                rd_valid_q,
    input logic [IBUF_PTR_W-1:0]               rd_slot_q,
    input logic                                fast,
    input logic [IBUF_PTR_W-1:0]               pf_slot_i,
    input logic [IBUF_DEPTH-1:0]               free_q,
    input logic [IBUF_DEPTH-1:0]               open_q
);

  // Frees of this cycle, by source
  logic [IBUF_DEPTH-1:0] store_vec, read_vec, err_vec, coh_vec, drop_vec, discard_vec, freed_vec;

  always_comb begin
    store_vec = '0;
    read_vec = '0;
    err_vec = '0;
    coh_vec = '0;
    drop_vec = '0;
    store_vec[alloc_slot_o] = store_i;
    read_vec[rd_slot_q] = rd_valid_q;
    if (fast) begin
      read_vec[pf_slot_i] = 1'b1;
    end
    err_vec[err_free_slot_i] = err_free_valid_i;
    coh_vec[coh_free_slot_i] = coh_free_valid_i;
    drop_vec[coh_drop_slot_i] = coh_drop_valid_i;
    discard_vec = link_up_i ? '0 : open_q;
    freed_vec = read_vec | err_vec | coh_vec | drop_vec | discard_vec;
  end

  // Slots in use and the rx VC each was stored on
  logic [IBUF_DEPTH-1:0] used_q;
  logic [  VC_IDX_W-1:0] vc_q  [IBUF_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        vc_q[s] <= '0;
      end
    end else begin
      used_q <= (used_q & ~freed_vec) | store_vec;
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        if (store_vec[s]) begin
          vc_q[s] <= rx_vc_i;
        end
      end
    end
  end

  // Each source frees used slots only, and no slot twice in a cycle
  logic frees_apart;

  always_comb begin
    frees_apart = (read_vec & err_vec) == '0 && (read_vec & coh_vec) == '0 &&
        (read_vec & drop_vec) == '0 && (read_vec & discard_vec) == '0 &&
        (err_vec & coh_vec) == '0 && (err_vec & drop_vec) == '0 &&
        (err_vec & discard_vec) == '0 && (coh_vec & drop_vec) == '0 &&
        (coh_vec & discard_vec) == '0 && (drop_vec & discard_vec) == '0;
  end

  // Frees per rx VC as the credit return must count them
  logic [NUM_VCS-1:0] counted;

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      logic [7:0] total;
      total = 8'(drop_credit_i && rx_vc_i == VC_IDX_W'(v));
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        total += 8'(freed_vec[s] && vc_q[s] == VC_IDX_W'(v));
      end
      counted[v] = 8'(free_inc_o[v]) == total;
    end
  end

  StoreIntoFreeSlot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !store_i || !used_q[alloc_slot_o]);
  FreeMaskExact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_q == ~used_q);
  FreedWereUsed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (freed_vec & ~used_q) == '0);
  FreedOnce : assert property (@(posedge clk_i) disable iff (!rst_ni) frees_apart);
  OpenWereUsed : assert property (@(posedge clk_i) disable iff (!rst_ni) (open_q & ~used_q) == '0);
  FreesCounted : assert property (@(posedge clk_i) disable iff (!rst_ni) &counted);

endmodule
