// Synthesized switch in place of csw_top, for the top-level testbench
//
// Synthesis writes each unpacked port array as one vector with element 0 in
// the top bits, and the netlist's own module is renamed csw_top_netlist when
// it is copied into the build folder. The checks below run from the first
// rising clock edge with the reset released: every control output must then
// be 0 or 1, also when the netlist started from unknown values.
`include "csw_assert.svh"

module csw_top
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS     = 8,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter int unsigned FLIT_W        = 256,
    parameter int unsigned FABRIC        = 0,
    parameter int unsigned SF_ENTRIES    = 0,
    parameter int unsigned NUM_AGENTS    = 4
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    output logic               link_ready_o  [NUM_PORTS],
    input  logic               link_ready_i  [NUM_PORTS],
    input  logic               rx_valid_i    [NUM_PORTS],
    input  logic  [FLIT_W-1:0] rx_data_i     [NUM_PORTS],
    input  side_t              rx_side_i     [NUM_PORTS],
    output logic               rx_crd_valid_o[NUM_PORTS],
    output crd_t               rx_crd_o      [NUM_PORTS],
    output logic               tx_valid_o    [NUM_PORTS],
    output logic  [FLIT_W-1:0] tx_data_o     [NUM_PORTS],
    output side_t              tx_side_o     [NUM_PORTS],
    input  logic               tx_crd_valid_i[NUM_PORTS],
    input  crd_t               tx_crd_i      [NUM_PORTS],
    input  logic  [      15:0] paddr_i,
    input  logic               psel_i,
    input  logic               penable_i,
    input  logic               pwrite_i,
    input  logic  [      31:0] pwdata_i,
    input  logic  [       3:0] pstrb_i,
    input  logic  [       2:0] pprot_i,
    output logic  [      31:0] prdata_o,
    output logic               pready_o,
    output logic               pslverr_o,
    output logic               irq_o
);

  localparam int unsigned SIDE_W = $bits(side_t);
  localparam int unsigned CRD_W = $bits(crd_t);

  logic [NUM_PORTS-1:0]          link_ready_out;
  logic [NUM_PORTS-1:0]          link_ready_in;
  logic [NUM_PORTS-1:0]          rx_valid;
  logic [NUM_PORTS*FLIT_W-1:0]   rx_data;
  logic [NUM_PORTS*SIDE_W-1:0]   rx_side;
  logic [NUM_PORTS-1:0]          rx_crd_valid;
  logic [NUM_PORTS*CRD_W-1:0]    rx_crd;
  logic [NUM_PORTS-1:0]          tx_valid;
  logic [NUM_PORTS*FLIT_W-1:0]   tx_data;
  logic [NUM_PORTS*SIDE_W-1:0]   tx_side;
  logic [NUM_PORTS-1:0]          tx_crd_valid;
  logic [NUM_PORTS*CRD_W-1:0]    tx_crd;

  // Port arrays to vectors
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    localparam int unsigned SLOT = NUM_PORTS - 1 - p;

    assign link_ready_o[p] = link_ready_out[SLOT];
    assign link_ready_in[SLOT] = link_ready_i[p];
    assign rx_valid[SLOT] = rx_valid_i[p];
    assign rx_data[SLOT*FLIT_W+:FLIT_W] = rx_data_i[p];
    assign rx_side[SLOT*SIDE_W+:SIDE_W] = rx_side_i[p];
    assign rx_crd_valid_o[p] = rx_crd_valid[SLOT];
    assign rx_crd_o[p] = rx_crd[SLOT*CRD_W+:CRD_W];
    assign tx_valid_o[p] = tx_valid[SLOT];
    assign tx_data_o[p] = tx_data[SLOT*FLIT_W+:FLIT_W];
    assign tx_side_o[p] = tx_side[SLOT*SIDE_W+:SIDE_W];
    assign tx_crd_valid[SLOT] = tx_crd_valid_i[p];
    assign tx_crd[SLOT*CRD_W+:CRD_W] = tx_crd_i[p];
  end

  csw_top_netlist u_netlist (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_ready_o  (link_ready_out),
      .link_ready_i  (link_ready_in),
      .rx_valid_i    (rx_valid),
      .rx_data_i     (rx_data),
      .rx_side_i     (rx_side),
      .rx_crd_valid_o(rx_crd_valid),
      .rx_crd_o      (rx_crd),
      .tx_valid_o    (tx_valid),
      .tx_data_o     (tx_data),
      .tx_side_o     (tx_side),
      .tx_crd_valid_i(tx_crd_valid),
      .tx_crd_i      (tx_crd),
      .paddr_i       (paddr_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o)
  );

  // Control outputs known out of reset
  logic [3*NUM_PORTS+2:0] control;
  assign control = {link_ready_out, rx_crd_valid, tx_valid, pready_o, pslverr_o, irq_o};

  `CSW_ASSERT(control_known_a, !$isunknown(control))

endmodule
