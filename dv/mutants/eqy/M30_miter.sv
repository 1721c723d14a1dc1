// Miter of the first fabric stage against its M30 copy
//
// Both copies get the same inputs and start from reset, which is held in the
// first cycle only. The ingress streams an input's message only after that
// input has been granted, so the miter lets an input's read stream be valid
// only once the input has had a grant since reset. Grants, paths and metadata
// must agree, and the path data wherever its metadata is valid.
//
// To make the proof inductive, the miter also asserts that every register of
// the two copies agrees, except an input's route register before its first
// grant. Path data registers carry no reset, so the proof script starts them
// at zero in both copies.

module csw_fab_first_miter
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter int unsigned FLIT_W = 4,
    parameter int unsigned BUF_DEPTH = EBUF_DEPTH,
    parameter int unsigned REQ_KEEP = 16,
    parameter int unsigned CREDIT_THRESHOLD = 16,
    parameter int unsigned QUEUE_CAP = 12,
    parameter int unsigned OUTPUT_CAP = 20,
    localparam int unsigned NUM_MIDDLE = NUM_PORTS / 8,
    localparam int unsigned NUM_IN = 8
) (
    input logic                        clk_i,
    input logic       [NUM_MIDDLE-1:0] fence_i,
    input alloc_req_t                  req_i    [   NUM_IN][NUM_CLASSES][NUM_PORTS],
    input fab_meta_t                   in_meta_i[   NUM_IN],
    input logic       [    FLIT_W-1:0] in_data_i[   NUM_IN],
    input buf_crd_t                    buf_crd_i[NUM_PATHS],
    input logic       [$clog2(NUM_PORTS)-1:0] buf_crd_dest_i[NUM_PATHS]
);

  // Reset in the first cycle. It is a register rather than an assumption,
  // so both copies start from one state by construction.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Read streams begin after the first grant of their input
  alloc_gnt_t gold_gnt[NUM_IN], gate_gnt[NUM_IN];
  fab_meta_t meta[NUM_IN];
  logic [NUM_IN-1:0] granted_q;

  always_ff @(posedge clk_i or negedge started_q) begin
    if (!started_q) begin
      granted_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        granted_q[i] <= granted_q[i] || gold_gnt[i].valid;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      meta[i] = in_meta_i[i];
      meta[i].valid = in_meta_i[i].valid && granted_q[i];
    end
  end

  fab_meta_t gold_meta[NUM_PATHS], gate_meta[NUM_PATHS];
  logic [FLIT_W-1:0] gold_data[NUM_PATHS], gate_data[NUM_PATHS];
  logic [NUM_PATHS-1:0] gold_idle, gate_idle;

  csw_fab_first_gold #(
      .NUM_PORTS       (NUM_PORTS),
      .NUM_MIDDLE      (NUM_MIDDLE),
      .VCS_PER_CLASS   (VCS_PER_CLASS),
      .FLIT_W          (FLIT_W),
      .BUF_DEPTH       (BUF_DEPTH),
      .REQ_KEEP        (REQ_KEEP),
      .CREDIT_THRESHOLD(CREDIT_THRESHOLD),
      .QUEUE_CAP       (QUEUE_CAP),
      .OUTPUT_CAP      (OUTPUT_CAP)
  ) u_gold (
      .clk_i      (clk_i),
      .rst_ni     (started_q),
      .fence_i    (fence_i),
      .req_i      (req_i),
      .gnt_o      (gold_gnt),
      .in_meta_i  (meta),
      .in_data_i  (in_data_i),
      .out_meta_o (gold_meta),
      .out_data_o (gold_data),
      .buf_crd_i    (buf_crd_i),
      .buf_crd_dest_i(buf_crd_dest_i),
      .path_idle_o  (gold_idle)
  );

  csw_fab_first_gate #(
      .NUM_PORTS       (NUM_PORTS),
      .NUM_MIDDLE      (NUM_MIDDLE),
      .VCS_PER_CLASS   (VCS_PER_CLASS),
      .FLIT_W          (FLIT_W),
      .BUF_DEPTH       (BUF_DEPTH),
      .REQ_KEEP        (REQ_KEEP),
      .CREDIT_THRESHOLD(CREDIT_THRESHOLD),
      .QUEUE_CAP       (QUEUE_CAP),
      .OUTPUT_CAP      (OUTPUT_CAP)
  ) u_gate (
      .clk_i      (clk_i),
      .rst_ni     (started_q),
      .fence_i    (fence_i),
      .req_i      (req_i),
      .gnt_o      (gate_gnt),
      .in_meta_i  (meta),
      .in_data_i  (in_data_i),
      .out_meta_o (gate_meta),
      .out_data_o (gate_data),
      .buf_crd_i    (buf_crd_i),
      .buf_crd_dest_i(buf_crd_dest_i),
      .path_idle_o  (gate_idle)
  );

  // Outputs agree
  logic grants_match, paths_match;

  always_comb begin
    grants_match = 1'b1;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      grants_match &= gold_gnt[i] == gate_gnt[i];
    end
    paths_match = gold_idle == gate_idle;
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      paths_match &= gold_meta[o] == gate_meta[o];
      paths_match &= !gold_meta[o].valid || gold_data[o] == gate_data[o];
    end
  end

  // Registers agree
  logic [NUM_IN-1:0] routes_match;
  logic [NUM_IN-1:0][1:0] requests_match;
  logic [NUM_PATHS-1:0][3:0] outputs_match;
  logic [NUM_PATHS-1:0] credits_match, caps_match, xbar_match;
  logic stage_match;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_state
    assign routes_match[i] = !granted_q[i] || u_gold.route_q[i] == u_gate.route_q[i];

    for (genvar l = 0; l < 2; l++) begin : g_level
      assign requests_match[i][l] = u_gold.u_match.g_in[i].g_level[l].u_arb.g_multi.mask_q ==
          u_gate.u_match.g_in[i].g_level[l].u_arb.g_multi.mask_q;
    end
  end

  for (genvar o = 0; o < NUM_PATHS; o++) begin : g_path_state
    for (genvar l = 0; l < 4; l++) begin : g_level
      assign outputs_match[o][l] = u_gold.u_match.g_out[o].g_level[l].u_arb.g_multi.mask_q ==
          u_gate.u_match.g_out[o].g_level[l].u_arb.g_multi.mask_q;
    end

    assign credits_match[o] =
        u_gold.g_credit[o].u_credit.crd_q == u_gate.g_credit[o].u_credit.crd_q &&
        u_gold.g_credit[o].u_credit.charge_valid_q == u_gate.g_credit[o].u_credit.charge_valid_q &&
        u_gold.g_credit[o].u_credit.charge_gvc_q == u_gate.g_credit[o].u_credit.charge_gvc_q &&
        u_gold.g_credit[o].u_credit.charge_flits_q == u_gate.g_credit[o].u_credit.charge_flits_q &&
        u_gold.g_credit[o].u_credit.ded_q == u_gate.g_credit[o].u_credit.ded_q &&
        u_gold.g_credit[o].u_credit.charged_q == u_gate.g_credit[o].u_credit.charged_q &&
        u_gold.g_credit[o].u_credit.shared_q == u_gate.g_credit[o].u_credit.shared_q &&
        u_gold.g_credit[o].u_credit.room_q == u_gate.g_credit[o].u_credit.room_q;

    assign caps_match[o] = u_gold.g_cap[o].u_cap.charge_q == u_gate.g_cap[o].u_cap.charge_q &&
        u_gold.g_cap[o].u_cap.charge_cls_q == u_gate.g_cap[o].u_cap.charge_cls_q &&
        u_gold.g_cap[o].u_cap.charge_out_q == u_gate.g_cap[o].u_cap.charge_out_q &&
        u_gold.g_cap[o].u_cap.charge_flits_q == u_gate.g_cap[o].u_cap.charge_flits_q &&
        u_gold.g_cap[o].u_cap.held_q == u_gate.g_cap[o].u_cap.held_q &&
        u_gold.g_cap[o].u_cap.out_held_q == u_gate.g_cap[o].u_cap.out_held_q &&
        u_gold.g_cap[o].u_cap.open_q == u_gate.g_cap[o].u_cap.open_q;

    assign xbar_match[o] = u_gold.u_xbar.g_out[o].meta_q == u_gate.u_xbar.g_out[o].meta_q &&
        u_gold.u_xbar.g_out[o].data_q == u_gate.u_xbar.g_out[o].data_q;
  end

  assign stage_match = u_gold.owed_q == u_gate.owed_q && u_gold.above_q == u_gate.above_q &&
      u_gold.charge_q == u_gate.charge_q && u_gold.charge_len_q == u_gate.charge_len_q &&
      u_gold.path_open_q == u_gate.path_open_q && u_gold.path_choice_q == u_gate.path_choice_q &&
      u_gold.pick_valid_q == u_gate.pick_valid_q &&
      u_gold.pick_onehot_q == u_gate.pick_onehot_q && u_gold.pick_idx_q == u_gate.pick_idx_q &&
      u_gold.rsp_turn_q == u_gate.rsp_turn_q &&
      u_gold.in_left_q == u_gate.in_left_q && u_gold.in_busy_q == u_gate.in_busy_q &&
      u_gold.out_left_q == u_gate.out_left_q && u_gold.out_busy_q == u_gate.out_busy_q;

  // One assertion, checked in the reset cycle too, so that it is inductive on
  // its own and the proof needs no lemma about the first cycle
  always_comb begin
    assert (grants_match && paths_match && (&routes_match) && (&requests_match) &&
            (&outputs_match) && (&credits_match) && (&caps_match) && (&xbar_match) &&
            stage_match);
  end

endmodule
