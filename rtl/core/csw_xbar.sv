// Flat crossbar with registered outputs
//
// Each output takes the input whose flit names it in dst_port. The allocator
// guarantees at most one such input.
`include "csw_assert.svh"

module csw_xbar
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN  = 16,
    parameter int unsigned NUM_OUT = 16,
    parameter int unsigned FLIT_W  = 512
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  fab_meta_t              in_meta_i [ NUM_IN],
    input  logic      [FLIT_W-1:0] in_data_i [ NUM_IN],
    output fab_meta_t              out_meta_o[NUM_OUT],
    output logic      [FLIT_W-1:0] out_data_o[NUM_OUT]
);

  // One-hot selects
  logic [NUM_OUT-1:0][NUM_IN-1:0] sel;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        sel[o][i] = in_meta_i[i].valid && in_meta_i[i].dst_port == PORT_W'(o);
      end
    end
  end

  csw_xbar_reg #(
      .NUM_IN (NUM_IN),
      .NUM_OUT(NUM_OUT),
      .FLIT_W (FLIT_W)
  ) u_xbar (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .sel_i     (sel),
      .in_meta_i (in_meta_i),
      .in_data_i (in_data_i),
      .out_meta_o(out_meta_o),
      .out_data_o(out_data_o)
  );

  // Checks
  `CSW_ASSERT_INIT(ParamCheck,
                   NUM_IN >= 1 && NUM_IN <= MAX_PORTS && NUM_OUT >= 1 && NUM_OUT <= MAX_PORTS)

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    `CSW_ASSERT(DestinationInRange, in_meta_i[i].valid |-> int'(in_meta_i[i].dst_port) < NUM_OUT)
  end

endmodule
