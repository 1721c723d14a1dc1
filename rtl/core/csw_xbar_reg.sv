// Crossbar with one-hot selects and registered outputs
`include "csw_assert.svh"

module csw_xbar_reg
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN  = 8,
    parameter int unsigned NUM_OUT = 8,
    parameter int unsigned FLIT_W  = 256
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic      [NUM_OUT-1:0][NUM_IN-1:0] sel_i,
    input  fab_meta_t                           in_meta_i [ NUM_IN],
    input  logic      [ FLIT_W-1:0]             in_data_i [ NUM_IN],
    output fab_meta_t                           out_meta_o[NUM_OUT],
    output logic      [ FLIT_W-1:0]             out_data_o[NUM_OUT]
);

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    fab_meta_t meta_d, meta_q;
    logic [FLIT_W-1:0] data_d, data_q;

    // AND-OR mux
    always_comb begin
      meta_d = '0;
      data_d = '0;
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        meta_d |= sel_i[o][i] ? in_meta_i[i] : '0;
        data_d |= sel_i[o][i] ? in_data_i[i] : '0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        meta_q <= '0;
      end else begin
        meta_q <= meta_d;
      end
    end

    // Data carries no reset and holds while no flit crosses.
    always_ff @(posedge clk_i) begin
      if (sel_i[o] != '0) begin
        data_q <= data_d;
      end
    end

    assign out_meta_o[o] = meta_q;
    assign out_data_o[o] = data_q;

    `CSW_ASSERT(OneInputPerOutput, $onehot0(sel_i[o]))
  end

  `CSW_ASSERT_INIT(ParamCheck,
                   NUM_IN >= 1 && NUM_IN <= MAX_PORTS && NUM_OUT >= 1 && NUM_OUT <= MAX_PORTS)

endmodule
