// Miter of the virtual output queues against their M07 copy
//
// Both copies get the same inputs and start from reset, which is held in the
// first cycle only. The one assumption is the allocator's contract: a grant
// names a port in range and a queue that offers a head in that cycle. The
// queues' own GrantPortInRange and GrantOffered assertions check it in every
// simulation that holds an ingress. Every output must agree in every cycle.

module csw_ingress_voq_miter
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    localparam int unsigned NUM_VOQS = NUM_CLASSES * NUM_PORTS,
    localparam int unsigned VOQ_W = $clog2(NUM_VOQS),
    localparam int unsigned NUM_APPS = 2
) (
    input logic                           clk_i,
    input logic       [              7:0] age_limit_i,
    input logic       [             15:0] head_timeout_i,
    input logic                           tick_i,
    input logic       [     NUM_APPS-1:0] app_valid_i,
    input logic       [        VOQ_W-1:0] app_voq_i     [     NUM_APPS],
    input logic       [   IBUF_PTR_W-1:0] app_slot_i    [     NUM_APPS],
    input logic       [        LEN_W-1:0] app_len_i     [     NUM_APPS],
    input logic       [     NUM_APPS-1:0] app_ordered_i,
    input logic       [         VC_W-1:0] app_vc_i      [     NUM_APPS],
    input logic       [  ORDER_IDX_W-1:0] app_entry_i   [     NUM_APPS],
    input logic       [   IBUF_PTR_W-1:0] msg_next_i    [   IBUF_DEPTH],
    input logic       [        LEN_W-1:0] msg_len_i     [   IBUF_DEPTH],
    input logic                           msg_ordered_i [   IBUF_DEPTH],
    input logic       [         VC_W-1:0] msg_vc_i      [   IBUF_DEPTH],
    input logic       [  ORDER_IDX_W-1:0] msg_entry_i   [   IBUF_DEPTH],
    input logic       [ORDER_ENTRIES-1:0] entry_pinned_i,
    input logic       [       PATH_W-1:0] entry_path_i  [ORDER_ENTRIES],
    input logic       [ORDER_ENTRIES-1:0] pin_next_i,
    input logic       [       PATH_W-1:0] path_next_i   [ORDER_ENTRIES],
    input alloc_gnt_t                     alloc_gnt_i
);

  // Reset in the first cycle. It is a register rather than an assumption,
  // so both copies start from one state by construction.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  typedef struct packed {
    logic [NUM_APPS-1:0]    next_we;
    logic [IBUF_PTR_W-1:0]  next_idx_0;
    logic [IBUF_PTR_W-1:0]  next_idx_1;
    logic [IBUF_PTR_W-1:0]  next_val_0;
    logic [IBUF_PTR_W-1:0]  next_val_1;
    logic [IBUF_PTR_W-1:0]  gnt_slot;
    logic [LEN_W-1:0]       gnt_len;
    logic                   gnt_ordered;
    logic [ORDER_IDX_W-1:0] gnt_entry;
    logic                   tmo_valid;
    logic [IBUF_PTR_W-1:0]  tmo_slot;
    logic                   tmo_ordered;
    logic [ORDER_IDX_W-1:0] tmo_entry;
    logic                   busy;
  } side_t;

  // Granted queue one-hot, as the allocator sends it beside the grant
  logic [NUM_VOQS-1:0] gnt_voq;
  assign gnt_voq = NUM_VOQS'(alloc_gnt_i.valid)
      << (32'(alloc_gnt_i.cls) * NUM_PORTS + 32'(alloc_gnt_i.port));

  side_t gold, gate;
  logic [IBUF_PTR_W-1:0] gold_next_idx[NUM_APPS], gate_next_idx[NUM_APPS];
  logic [IBUF_PTR_W-1:0] gold_next_val[NUM_APPS], gate_next_val[NUM_APPS];
  alloc_req_t gold_req[NUM_CLASSES][NUM_PORTS], gate_req[NUM_CLASSES][NUM_PORTS];

  assign gold.next_idx_0 = gold_next_idx[0];
  assign gold.next_idx_1 = gold_next_idx[1];
  assign gold.next_val_0 = gold_next_val[0];
  assign gold.next_val_1 = gold_next_val[1];
  assign gate.next_idx_0 = gate_next_idx[0];
  assign gate.next_idx_1 = gate_next_idx[1];
  assign gate.next_val_0 = gate_next_val[0];
  assign gate.next_val_1 = gate_next_val[1];

  csw_ingress_voq_gold #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (started_q),
      .age_limit_i   (age_limit_i),
      .head_timeout_i(head_timeout_i),
      .tick_i        (tick_i),
      .app_valid_i   (app_valid_i),
      .app_voq_i     (app_voq_i),
      .app_slot_i    (app_slot_i),
      .app_len_i     (app_len_i),
      .app_ordered_i (app_ordered_i),
      .app_vc_i      (app_vc_i),
      .app_entry_i   (app_entry_i),
      .msg_next_i    (msg_next_i),
      .msg_len_i     (msg_len_i),
      .msg_ordered_i (msg_ordered_i),
      .msg_vc_i      (msg_vc_i),
      .msg_entry_i   (msg_entry_i),
      .next_we_o     (gold.next_we),
      .next_idx_o    (gold_next_idx),
      .next_val_o    (gold_next_val),
      .entry_pinned_i(entry_pinned_i),
      .entry_path_i  (entry_path_i),
      .pin_next_i    (pin_next_i),
      .path_next_i   (path_next_i),
      .alloc_req_o   (gold_req),
      .alloc_gnt_i   (alloc_gnt_i),
      .gnt_voq_i     (gnt_voq),
      .gnt_slot_o    (gold.gnt_slot),
      .gnt_len_o     (gold.gnt_len),
      .gnt_ordered_o (gold.gnt_ordered),
      .gnt_entry_o   (gold.gnt_entry),
      .tmo_valid_o   (gold.tmo_valid),
      .tmo_slot_o    (gold.tmo_slot),
      .tmo_ordered_o (gold.tmo_ordered),
      .tmo_entry_o   (gold.tmo_entry),
      .busy_o        (gold.busy)
  );

  csw_ingress_voq_gate #(
      .NUM_PORTS(NUM_PORTS)
  ) u_gate (
      .clk_i         (clk_i),
      .rst_ni        (started_q),
      .age_limit_i   (age_limit_i),
      .head_timeout_i(head_timeout_i),
      .tick_i        (tick_i),
      .app_valid_i   (app_valid_i),
      .app_voq_i     (app_voq_i),
      .app_slot_i    (app_slot_i),
      .app_len_i     (app_len_i),
      .app_ordered_i (app_ordered_i),
      .app_vc_i      (app_vc_i),
      .app_entry_i   (app_entry_i),
      .msg_next_i    (msg_next_i),
      .msg_len_i     (msg_len_i),
      .msg_ordered_i (msg_ordered_i),
      .msg_vc_i      (msg_vc_i),
      .msg_entry_i   (msg_entry_i),
      .next_we_o     (gate.next_we),
      .next_idx_o    (gate_next_idx),
      .next_val_o    (gate_next_val),
      .entry_pinned_i(entry_pinned_i),
      .entry_path_i  (entry_path_i),
      .pin_next_i    (pin_next_i),
      .path_next_i   (path_next_i),
      .alloc_req_o   (gate_req),
      .alloc_gnt_i   (alloc_gnt_i),
      .gnt_voq_i     (gnt_voq),
      .gnt_slot_o    (gate.gnt_slot),
      .gnt_len_o     (gate.gnt_len),
      .gnt_ordered_o (gate.gnt_ordered),
      .gnt_entry_o   (gate.gnt_entry),
      .tmo_valid_o   (gate.tmo_valid),
      .tmo_slot_o    (gate.tmo_slot),
      .tmo_ordered_o (gate.tmo_ordered),
      .tmo_entry_o   (gate.tmo_entry),
      .busy_o        (gate.busy)
  );

  // Contract of the allocator
  logic grant_ok;

  always_comb begin
    grant_ok = !alloc_gnt_i.valid;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (alloc_gnt_i.valid && alloc_gnt_i.cls == cls_e'(c) &&
            alloc_gnt_i.port == PORT_W'(p)) begin
          grant_ok = gold_req[c][p].valid;
        end
      end
    end
    assume (grant_ok);
  end

  // Queue state agrees, except the second-valid flag of an empty queue,
  // which the M07 copy holds at 1 in the first cycle after reset. A timed-out
  // queue is never empty, so the timeout pick never pops one, and a queue
  // offers exactly while its head is valid and not timed out, so the contract
  // never lets a grant pop an empty one. Together with the contract this
  // makes the check inductive in one step.
  logic queues_match, regs_match;

  always_comb begin
    queues_match = 1'b1;
    for (int unsigned q = 0; q < NUM_VOQS; q++) begin
      queues_match &= u_gold.head_valid_q[q] == u_gate.head_valid_q[q] &&
          u_gold.head_q[q] == u_gate.head_q[q] && u_gold.head_len_q[q] == u_gate.head_len_q[q] &&
          u_gold.head_ordered_q[q] == u_gate.head_ordered_q[q] &&
          u_gold.head_vc_q[q] == u_gate.head_vc_q[q] &&
          u_gold.head_entry_q[q] == u_gate.head_entry_q[q] &&
          (!u_gold.head_valid_q[q] || u_gold.second_valid_q[q] == u_gate.second_valid_q[q]) &&
          u_gold.second_q[q] == u_gate.second_q[q] &&
          u_gold.second_len_q[q] == u_gate.second_len_q[q] &&
          u_gold.second_ordered_q[q] == u_gate.second_ordered_q[q] &&
          u_gold.second_vc_q[q] == u_gate.second_vc_q[q] &&
          u_gold.second_entry_q[q] == u_gate.second_entry_q[q] &&
          u_gold.tail_q[q] == u_gate.tail_q[q] && u_gold.age_q[q] == u_gate.age_q[q] &&
          u_gold.timed_out_q[q] == u_gate.timed_out_q[q] &&
          u_gold.aged_q[q] == u_gate.aged_q[q] &&
          u_gold.offer_valid_q[q] == u_gate.offer_valid_q[q] &&
          u_gold.head_pinned_q[q] == u_gate.head_pinned_q[q] &&
          u_gold.head_path_q[q] == u_gate.head_path_q[q] &&
          u_gold.offer_next_q[q] == u_gate.offer_next_q[q] &&
          (!u_gold.timed_out_q[q] || u_gold.head_valid_q[q]) &&
          u_gold.offer_valid_q[q] == (u_gold.head_valid_q[q] && !u_gold.timed_out_q[q]);
    end

    regs_match = u_gold.gnt_fix_valid_q == u_gate.gnt_fix_valid_q &&
        u_gold.gnt_late_q == u_gate.gnt_late_q &&
        u_gold.gnt_fix_voq_q == u_gate.gnt_fix_voq_q &&
        u_gold.tmo_fix_valid_q == u_gate.tmo_fix_valid_q &&
        u_gold.tmo_fix_voq_q == u_gate.tmo_fix_voq_q && u_gold.link_we_q == u_gate.link_we_q;
    for (int unsigned a = 0; a < NUM_APPS; a++) begin
      regs_match &= u_gold.link_idx_q[a] == u_gate.link_idx_q[a] &&
          u_gold.link_val_q[a] == u_gate.link_val_q[a];
    end
  end

  // Outputs agree
  logic reqs_match;

  always_comb begin
    reqs_match = 1'b1;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        reqs_match &= gold_req[c][p] == gate_req[c][p];
      end
    end
    assert (queues_match && regs_match && gold == gate && reqs_match);
  end

endmodule
