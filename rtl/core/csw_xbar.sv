// Flat crossbar with registered outputs
//
// Each output selects the input whose flit names it in dst_port, through a
// one-hot AND-OR mux. The allocator guarantees at most one such input.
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
  logic [NUM_OUT-1:0] sel_any;

  always_comb begin
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        sel[o][i] = in_meta_i[i].valid && in_meta_i[i].dst_port == PORT_W'(o);
      end
      sel_any[o] = sel[o] != '0;
    end
  end

  // Output muxes and registers
  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    fab_meta_t meta_d, meta_q;
    logic [FLIT_W-1:0] data_d, data_q;

    always_comb begin
      meta_d = '0;
      data_d = '0;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        meta_d |= sel[o][i] ? in_meta_i[i] : '0;
        data_d |= sel[o][i] ? in_data_i[i] : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= '0;
      end else begin
        meta_q <= meta_d;
      end
    end

    // Data carries no reset, and holds while no flit arrives.
    always_ff @(posedge clk_i) begin
      if (sel_any[o]) begin
        data_q <= data_d;
      end
    end

    assign out_meta_o[o] = meta_q;
    assign out_data_o[o] = data_q;

    `CSW_ASSERT(OneInputPerOutput, $onehot0(sel[o]))
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck,
                   NUM_IN >= 1 && NUM_IN <= MAX_PORTS && NUM_OUT >= 1 && NUM_OUT <= MAX_PORTS)

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in_check
    `CSW_ASSERT(DestinationInRange, in_meta_i[i].valid |-> int'(in_meta_i[i].dst_port) < NUM_OUT)
  end

endmodule
