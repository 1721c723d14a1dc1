// Receive credits of one port
//
// Every credit of the allotment is in exactly one place: held by the link
// partner, charged to a VC for a flit inside the switch, or owed to the
// partner without a flit (after reset and after a link drop). A freed flit
// adds to its VC's pending count, and we return one credit per cycle, owed
// credits first, then pending ones by round robin over the VCs, each from the
// pool that its VC's charges say.
`include "csw_assert.svh"

module csw_ingress_credit
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    // Credits of the allotment and of its protected pool. Only the proofs
    // set them below the buffer's.
    parameter int unsigned DEPTH = IBUF_DEPTH,
    parameter int unsigned PROT = PROT_CREDITS,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W = $clog2(NUM_VCS),
    localparam int unsigned INC_W = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            rst_pin_ni,
    input  logic                            link_up_i,
    // credit check of the flit in the rx register
    input  logic                            flit_valid_i,
    input  logic  [VC_IDX_W-1:0]            flit_vc_i,
    input  cls_e                            flit_cls_i,
    input  pool_e                           flit_pool_i,
    output logic                            credit_ok_o,
    // flits freed, per VC
    input  logic  [ NUM_VCS-1:0][INC_W-1:0] free_inc_i,
    // credit return on the link
    output logic                            rx_crd_valid_o,
    output crd_t                            rx_crd_o
);

  localparam int unsigned GEN_CREDITS = DEPTH - NUM_VCS - PROT;
  localparam int unsigned CNT_W = $clog2(DEPTH + 1);

  logic [NUM_VCS-1:0] held_ded_d, held_ded_q;
  logic [NUM_VCS-1:0] owed_ded_d, owed_ded_q;
  logic [NUM_VCS-1:0] charged_ded_d, charged_ded_q;
  logic [CNT_W-1:0] held_prot_d, held_prot_q;
  logic [CNT_W-1:0] held_gen_d, held_gen_q;
  logic [CNT_W-1:0] owed_prot_d, owed_prot_q;
  logic [CNT_W-1:0] owed_gen_d, owed_gen_q;
  logic [NUM_VCS-1:0][CNT_W-1:0] charged_prot_d, charged_prot_q;
  logic [NUM_VCS-1:0][CNT_W-1:0] charged_gen_d, charged_gen_q;
  logic [NUM_VCS-1:0][CNT_W-1:0] pending_d, pending_q;

  logic crd_valid_d, crd_valid_q;
  crd_t crd_d, crd_q;

  // Credit check
  logic has_credit;
  always_comb begin
    has_credit = 1'b0;
    unique case (flit_pool_i)
      POOL_DED:  has_credit = held_ded_q[flit_vc_i];
      POOL_PROT: has_credit = (flit_cls_i != CLS_REQ) && (held_prot_q != '0);
      POOL_GEN:  has_credit = held_gen_q != '0;
      default:   has_credit = 1'b0;
    endcase
  end

  assign credit_ok_o = link_up_i && flit_valid_i && has_credit;

  // Owed credits, dedicated ones by lowest VC
  logic [ NUM_VCS-1:0] owed_ded_gnt;
  logic [VC_IDX_W-1:0] owed_ded_idx;
  logic owed_ded_any, owed_any;

  csw_prio_arb #(
      .N(NUM_VCS)
  ) u_owed_pick (
      .req_i(owed_ded_q),
      .gnt_o(owed_ded_gnt),
      .idx_o(owed_ded_idx),
      .any_o(owed_ded_any)
  );

  assign owed_any = owed_ded_any || (owed_prot_q != '0) || (owed_gen_q != '0);

  // Pending credits, round robin over VCs
  logic [NUM_VCS-1:0] pending_req, pending_gnt;
  logic [VC_IDX_W-1:0] pending_idx;
  logic pending_any, pending_take;

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_pending_req
    assign pending_req[v] = pending_q[v] != '0;
  end

  assign pending_take = link_up_i && !owed_any && pending_any;

  csw_rr_arb #(
      .N(NUM_VCS)
  ) u_pending_pick (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (pending_req),
      .update_i(pending_take),
      .gnt_o   (pending_gnt),
      .idx_o   (pending_idx),
      .any_o   (pending_any)
  );

  // Return choice
  logic ret_valid;
  pool_e ret_pool;
  logic [VC_IDX_W-1:0] ret_vc;
  logic ret_owed;

  always_comb begin
    ret_valid = 1'b0;
    ret_owed = 1'b0;
    ret_pool = POOL_DED;
    ret_vc = '0;
    if (link_up_i) begin
      if (owed_ded_any) begin
        ret_valid = 1'b1;
        ret_owed = 1'b1;
        ret_pool = POOL_DED;
        ret_vc = owed_ded_idx;
      end else if (owed_prot_q != '0) begin
        ret_valid = 1'b1;
        ret_owed  = 1'b1;
        ret_pool  = POOL_PROT;
      end else if (owed_gen_q != '0) begin
        ret_valid = 1'b1;
        ret_owed  = 1'b1;
        ret_pool  = POOL_GEN;
      end else if (pending_any) begin
        ret_valid = 1'b1;
        ret_vc = pending_idx;
        if (charged_gen_q[pending_idx] != '0) begin
          ret_pool = POOL_GEN;
        end else if (charged_prot_q[pending_idx] != '0) begin
          ret_pool = POOL_PROT;
        end else begin
          ret_pool = POOL_DED;
        end
      end
    end
  end

  // Credit output, class and VC named by the global VC
  always_comb begin
    crd_valid_d = ret_valid;
    crd_d.pool = ret_pool;
    crd_d.cls = CLS_REQ;
    crd_d.vc = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned k = 0; k < VCS_PER_CLASS; k++) begin
        if (ret_vc == VC_IDX_W'(c * VCS_PER_CLASS + k)) begin
          crd_d.cls = cls_e'(c);
          crd_d.vc  = VC_W'(k);
        end
      end
    end
    if (ret_owed && ret_pool != POOL_DED) begin
      crd_d.cls = CLS_RSP;
      crd_d.vc  = '0;
    end
  end

  // Counter update
  logic accept;
  assign accept = credit_ok_o;

  always_comb begin
    held_ded_d = held_ded_q;
    owed_ded_d = owed_ded_q;
    charged_ded_d = charged_ded_q;
    held_prot_d = held_prot_q;
    held_gen_d = held_gen_q;
    owed_prot_d = owed_prot_q;
    owed_gen_d = owed_gen_q;
    charged_prot_d = charged_prot_q;
    charged_gen_d = charged_gen_q;

    if (!link_up_i) begin
      // The partner drops what it held, so we owe it again.
      owed_ded_d  = owed_ded_q | held_ded_q;
      held_ded_d  = '0;
      owed_prot_d = owed_prot_q + held_prot_q;
      held_prot_d = '0;
      owed_gen_d  = owed_gen_q + held_gen_q;
      held_gen_d  = '0;
    end else begin
      // Flit taken on its pool
      if (accept) begin
        unique case (flit_pool_i)
          POOL_DED: begin
            held_ded_d[flit_vc_i] = 1'b0;
            charged_ded_d[flit_vc_i] = 1'b1;
          end
          POOL_PROT: begin
            held_prot_d = held_prot_d - 1'b1;
            charged_prot_d[flit_vc_i] = charged_prot_d[flit_vc_i] + 1'b1;
          end
          default: begin
            held_gen_d = held_gen_d - 1'b1;
            charged_gen_d[flit_vc_i] = charged_gen_d[flit_vc_i] + 1'b1;
          end
        endcase
      end

      // Credit returned
      if (ret_valid) begin
        unique case (ret_pool)
          POOL_DED: begin
            held_ded_d[ret_vc] = 1'b1;
            if (ret_owed) begin
              owed_ded_d[ret_vc] = 1'b0;
            end else begin
              charged_ded_d[ret_vc] = 1'b0;
            end
          end
          POOL_PROT: begin
            held_prot_d = held_prot_d + 1'b1;
            if (ret_owed) begin
              owed_prot_d = owed_prot_d - 1'b1;
            end else begin
              charged_prot_d[ret_vc] = charged_prot_d[ret_vc] - 1'b1;
            end
          end
          default: begin
            held_gen_d = held_gen_d + 1'b1;
            if (ret_owed) begin
              owed_gen_d = owed_gen_d - 1'b1;
            end else begin
              charged_gen_d[ret_vc] = charged_gen_d[ret_vc] - 1'b1;
            end
          end
        endcase
      end
    end
  end

  // Pending count per VC
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      pending_d[v] = pending_q[v] + CNT_W'(free_inc_i[v]);
      if (pending_take && pending_idx == VC_IDX_W'(v)) begin
        pending_d[v] = pending_d[v] - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_ded_q <= '0;
      owed_ded_q <= '1;
      charged_ded_q <= '0;
      held_prot_q <= '0;
      held_gen_q <= '0;
      owed_prot_q <= CNT_W'(PROT);
      owed_gen_q <= CNT_W'(GEN_CREDITS);
      charged_prot_q <= '0;
      charged_gen_q <= '0;
      pending_q <= '0;
    end else begin
      held_ded_q <= held_ded_d;
      owed_ded_q <= owed_ded_d;
      charged_ded_q <= charged_ded_d;
      held_prot_q <= held_prot_d;
      held_gen_q <= held_gen_d;
      owed_prot_q <= owed_prot_d;
      owed_gen_q <= owed_gen_d;
      charged_prot_q <= charged_prot_d;
      charged_gen_q <= charged_gen_d;
      pending_q <= pending_d;
    end
  end

  // Pin register, cleared synchronously so that the credit return changes
  // only at clock edges, also when the reset falls between them
  always_ff @(posedge clk_i) begin
    if (!rst_pin_ni) begin
      crd_valid_q <= 1'b0;
      crd_q <= '0;
    end else begin
      crd_valid_q <= crd_valid_d;
      crd_q <= crd_d;
    end
  end

  assign rx_crd_valid_o = crd_valid_q;
  assign rx_crd_o = crd_q;

  logic unused_gnt;
  assign unused_gnt = ^{owed_ded_gnt, pending_gnt};

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_VCS >= 4 && NUM_VCS <= MAX_VCS && GEN_CREDITS >= 1)

`ifndef SYNTHESIS
  function automatic int unsigned sum_counts(logic [NUM_VCS-1:0][CNT_W-1:0] counts);
    int unsigned total;
    total = 0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      total += 32'(counts[v]);
    end
    return total;
  endfunction

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc_check
    `CSW_ASSERT(DedicatedOnce, $onehot({held_ded_q[v], owed_ded_q[v], charged_ded_q[v]}))
    `CSW_ASSERT(
        PendingCharged,
        32'(pending_q[v]) <= 32'(charged_ded_q[v]) + 32'(charged_prot_q[v]) + 32'(charged_gen_q[v]))
  end
  `CSW_ASSERT(ProtectedAllotment, 32'(held_prot_q) + 32'(owed_prot_q) + sum_counts(charged_prot_q
              ) == PROT)
  `CSW_ASSERT(GeneralAllotment, 32'(held_gen_q) + 32'(owed_gen_q) + sum_counts(charged_gen_q
              ) == GEN_CREDITS)
  `CSW_ASSERT(NoReturnWhileDown, !link_up_i |-> !ret_valid)
  `CSW_ASSERT(CheckKnown, !$isunknown({flit_valid_i, link_up_i}))
`endif

endmodule
