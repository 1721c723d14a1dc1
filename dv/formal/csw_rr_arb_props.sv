// Progress check of csw_rr_arb that the proofs and the simulator share
//
// A request held high is granted before N accepted grants (update_i) have gone
// to other requesters, whatever the others request.
module csw_rr_arb_props #(
    parameter int unsigned N = 4,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [N-1:0] req_i,
    input logic         update_i,
    input logic [N-1:0] gnt_o,
    input logic         any_o
);

  // Accepted grants to others while each request waits
  logic [N-1:0][WAIT_W-1:0] waited_q;

  for (genvar i = 0; i < N; i++) begin : g_wait
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waited_q[i] <= '0;
      end else if (!req_i[i] || (gnt_o[i] && update_i)) begin
        waited_q[i] <= '0;
      end else if (update_i && any_o && waited_q[i] != WAIT_W'(N)) begin
        waited_q[i] <= waited_q[i] + 1'b1;
      end
    end

    WaitBounded :
    assert property (@(posedge clk_i) disable iff (!rst_ni) waited_q[i] < WAIT_W'(N));

    // After N-1 grants to others the pointer has reached this request
    logic last_wait;

    assign last_wait = req_i[i] && waited_q[i] == WAIT_W'(N - 1);

`ifdef FORMAL
    LastWaitGranted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !last_wait || gnt_o[i]);
`else
    LastWaitGranted :
    assert property (@(posedge clk_i) disable iff (!rst_ni) last_wait |-> gnt_o[i]);
`endif
  end

  GrantOneHot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & (gnt_o - 1'b1)) == '0);
  GrantToRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o & ~req_i) == '0);
  AnyIffRequest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) any_o == (req_i != '0));
  GrantIffAny :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_o != '0) == any_o);

endmodule
