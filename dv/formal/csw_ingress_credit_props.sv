// Checks of the receive credits at the ports of csw_ingress_credit that the
// proofs and the simulator share
//
// We follow what the link partner holds of each pool from the credits
// returned and the flits accepted, and the flits inside from the flits
// accepted and freed. A flit is accepted only on a credit the partner holds,
// no pool goes above its size, and credits held plus flits inside never pass
// the buffer, so an accepted flit always finds a free slot.
module csw_ingress_credit_props
  import csw_pkg::*;
#(
    parameter  int unsigned VCS_PER_CLASS = 2,
    parameter  int unsigned DEPTH         = IBUF_DEPTH,
    parameter  int unsigned PROT          = PROT_CREDITS,
    localparam int unsigned NUM_VCS       = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W      = $clog2(NUM_VCS),
    localparam int unsigned INC_W         = 4
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           link_up_i,
    input logic                           flit_valid_i,
    input logic [VC_IDX_W-1:0]            flit_vc_i,
    input cls_e                           flit_cls_i,
    input pool_e                          flit_pool_i,
    input logic                           credit_ok_o,
    input logic [ NUM_VCS-1:0][INC_W-1:0] free_inc_i,
    input logic                           rx_crd_valid_o,
    input crd_t                           rx_crd_o
);

  localparam int unsigned GEN_CREDITS = DEPTH - NUM_VCS - PROT;
  localparam int unsigned CNT_W = 8;

  // Credit returned this cycle, seen by the partner only while the link is up
  logic ret;
  logic [VC_IDX_W-1:0] ret_vc;

  assign ret = rx_crd_valid_o && link_up_i;

  always_comb begin
    ret_vc = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned k = 0; k < VCS_PER_CLASS; k++) begin
        if (rx_crd_o.cls == cls_e'(c) && rx_crd_o.vc == VC_W'(k)) begin
          ret_vc = VC_IDX_W'(c * VCS_PER_CLASS + k);
        end
      end
    end
  end

  // Credits the partner holds, and flits inside
  logic [NUM_VCS-1:0][1:0] ded_q;
  logic [CNT_W-1:0] prot_q, gen_q;
  logic [NUM_VCS-1:0][CNT_W-1:0] inside_q;

  logic [NUM_VCS-1:0][1:0] ded_now;
  logic [CNT_W-1:0] prot_now, gen_now;
  logic [CNT_W+3:0] total;

  always_comb begin
    ded_now  = ded_q;
    prot_now = prot_q;
    gen_now  = gen_q;
    if (ret) begin
      unique case (rx_crd_o.pool)
        POOL_DED:  ded_now[ret_vc] = ded_q[ret_vc] + 1'b1;
        POOL_PROT: prot_now = prot_q + 1'b1;
        default:   gen_now = gen_q + 1'b1;
      endcase
    end
    total = (CNT_W + 4)'(prot_now) + (CNT_W + 4)'(gen_now);
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      total += (CNT_W + 4)'(ded_now[v]) + (CNT_W + 4)'(inside_q[v]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ded_q    <= '0;
      prot_q   <= '0;
      gen_q    <= '0;
      inside_q <= '0;
    end else begin
      if (!link_up_i) begin
        ded_q  <= '0;
        prot_q <= '0;
        gen_q  <= '0;
      end else begin
        ded_q  <= ded_now;
        prot_q <= prot_now;
        gen_q  <= gen_now;
        if (credit_ok_o) begin
          unique case (flit_pool_i)
            POOL_DED:  ded_q[flit_vc_i] <= ded_now[flit_vc_i] - 1'b1;
            POOL_PROT: prot_q <= prot_now - 1'b1;
            default:   gen_q <= gen_now - 1'b1;
          endcase
        end
      end
      for (int unsigned v = 0; v < NUM_VCS; v++) begin
        inside_q[v] <= inside_q[v] - CNT_W'(free_inc_i[v]) +
            CNT_W'(credit_ok_o && flit_vc_i == VC_IDX_W'(v));
      end
    end
  end

  // The credit the accepted flit spends
  logic spent;

  always_comb begin
    unique case (flit_pool_i)
      POOL_DED:  spent = ded_now[flit_vc_i] != '0;
      POOL_PROT: spent = prot_now != '0 && flit_cls_i != CLS_REQ;
      POOL_GEN:  spent = gen_now != '0;
      default:   spent = 1'b0;
    endcase
  end

  AcceptOnHeldCredit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !credit_ok_o || (link_up_i && spent));
  ProtectedWithinSize :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(prot_now) <= PROT);
  GeneralWithinSize :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(gen_now) <= GEN_CREDITS);
  AllotmentWithinBuffer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(total) <= DEPTH);

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_vc
    DedicatedWithinSize :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ded_now[v] <= 2'd1);

    // Only flits inside are freed, which the ingress must keep. A flit
    // dropped on arrival is freed in the cycle it is accepted.
    logic [CNT_W-1:0] freeable;

    assign freeable = inside_q[v] + CNT_W'(credit_ok_o && flit_vc_i == VC_IDX_W'(v));

`ifdef FORMAL
    FreedWereInside :
    assume property (@(posedge clk_i) disable iff (!rst_ni) CNT_W'(free_inc_i[v]) <= freeable);
`else
    FreedWereInside :
    assert property (@(posedge clk_i) disable iff (!rst_ni) CNT_W'(free_inc_i[v]) <= freeable);
`endif
  end

endmodule
