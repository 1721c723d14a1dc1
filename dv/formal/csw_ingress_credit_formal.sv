// Proof wrapper of csw_ingress_credit: free flits, pools, link state and
// frees of flits inside, reset in the first cycle and whenever the inputs ask
// for it
//
// We also assert how the unit's own counters relate to the partner's view
// and the flits inside. These read the unit's registers and must follow any
// change to them.
module csw_ingress_credit_formal
  import csw_pkg::*;
#(
    parameter  int unsigned VCS_PER_CLASS = 1,
    parameter  int unsigned DEPTH         = IBUF_DEPTH,
    parameter  int unsigned PROT          = PROT_CREDITS,
    localparam int unsigned NUM_VCS       = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W      = $clog2(NUM_VCS),
    localparam int unsigned INC_W         = 4
) (
    input logic                           clk_i,
    input logic                           reset_i,
    input logic                           link_up_i,
    input logic                           flit_valid_i,
    input logic [VC_IDX_W-1:0]            flit_vc_i,
    input pool_e                          flit_pool_i,
    input logic [ NUM_VCS-1:0][INC_W-1:0] free_inc_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // The class follows from the VC
  cls_e flit_cls;

  always_comb begin
    flit_cls = CLS_REQ;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (flit_vc_i == VC_IDX_W'(v)) begin
        flit_cls = cls_e'(v / VCS_PER_CLASS);
      end
    end
  end

  logic credit_ok;
  logic rx_crd_valid;
  crd_t rx_crd;

  csw_ingress_credit #(
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .DEPTH        (DEPTH),
      .PROT         (PROT)
  ) u_credit (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .rst_pin_ni    (rst_n),
      .link_up_i     (link_up_i),
      .flit_valid_i  (flit_valid_i),
      .flit_vc_i     (flit_vc_i),
      .flit_cls_i    (flit_cls),
      .flit_pool_i   (flit_pool_i),
      .credit_ok_o   (credit_ok),
      .free_inc_i    (free_inc_i),
      .rx_crd_valid_o(rx_crd_valid),
      .rx_crd_o      (rx_crd)
  );

  csw_ingress_credit_props #(
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .DEPTH        (DEPTH),
      .PROT         (PROT)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .link_up_i     (link_up_i),
      .flit_valid_i  (flit_valid_i),
      .flit_vc_i     (flit_vc_i),
      .flit_cls_i    (flit_cls),
      .flit_pool_i   (flit_pool_i),
      .credit_ok_o   (credit_ok),
      .free_inc_i    (free_inc_i),
      .rx_crd_valid_o(rx_crd_valid),
      .rx_crd_o      (rx_crd)
  );

  // Counters of the unit against the partner's view and the flits inside
  localparam int unsigned GEN_CREDITS = DEPTH - NUM_VCS - PROT;

  logic wire_prot, wire_gen;
  logic [NUM_VCS-1:0] wire_ded;
  logic [9:0] prot_sum, gen_sum;
  logic [NUM_VCS-1:0] ded_ok, inside_ok;

  always_comb begin
    wire_prot = rx_crd_valid && rx_crd.pool == POOL_PROT;
    wire_gen  = rx_crd_valid && rx_crd.pool == POOL_GEN;
    prot_sum  = 10'(u_credit.held_prot_q) + 10'(u_credit.owed_prot_q);
    gen_sum   = 10'(u_credit.held_gen_q) + 10'(u_credit.owed_gen_q);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      wire_ded[v] = rx_crd_valid && rx_crd.pool == POOL_DED &&
          rx_crd.cls == cls_e'(v / VCS_PER_CLASS) && rx_crd.vc == VC_W'(v % VCS_PER_CLASS);
      prot_sum += 10'(u_credit.charged_prot_q[v]);
      gen_sum += 10'(u_credit.charged_gen_q[v]);
      ded_ok[v] = 2'(u_credit.held_ded_q[v]) + 2'(u_credit.owed_ded_q[v]) +
          2'(u_credit.charged_ded_q[v]) == 2'd1 &&
          10'(u_credit.held_ded_q[v]) == 10'(u_props.ded_q[v]) + 10'(wire_ded[v]);
      inside_ok[v] = 10'(u_props.inside_q[v]) + 10'(u_credit.pending_q[v]) ==
          10'(u_credit.charged_ded_q[v]) + 10'(u_credit.charged_prot_q[v]) +
          10'(u_credit.charged_gen_q[v]);
    end
  end

  always_comb begin
    if (rst_n) begin
      ProtectedCounted :
      assert (prot_sum == 10'(PROT) &&
              10'(u_credit.held_prot_q) == 10'(u_props.prot_q) + 10'(wire_prot));
      GeneralCounted :
      assert (gen_sum == 10'(GEN_CREDITS) &&
              10'(u_credit.held_gen_q) == 10'(u_props.gen_q) + 10'(wire_gen));
      DedicatedCounted : assert (&ded_ok);
      CreditPoolKnown : assert (!rx_crd_valid || rx_crd.pool != 2'd3);
      CreditVcKnown : assert (!rx_crd_valid || 32'(rx_crd.vc) < VCS_PER_CLASS);
      InsideCounted : assert (&inside_ok);
    end
  end

endmodule
