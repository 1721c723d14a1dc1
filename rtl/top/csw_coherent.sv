// Coherent build: 16 ports, 512-bit flits, flat crossbar and a 128K-entry filter
module csw_coherent
  import csw_pkg::*;
#(
    localparam int unsigned NUM_PORTS     = 16,
    localparam int unsigned VCS_PER_CLASS = 2,
    localparam int unsigned FLIT_W        = 512,
    localparam int unsigned FABRIC        = 0,
    localparam int unsigned SF_ENTRIES    = 131072,
    localparam int unsigned NUM_AGENTS    = 16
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

  csw_top #(
      .NUM_PORTS    (NUM_PORTS),
      .VCS_PER_CLASS(VCS_PER_CLASS),
      .FLIT_W       (FLIT_W),
      .FABRIC       (FABRIC),
      .SF_ENTRIES   (SF_ENTRIES),
      .NUM_AGENTS   (NUM_AGENTS)
  ) u_top (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .link_ready_o  (link_ready_o),
      .link_ready_i  (link_ready_i),
      .rx_valid_i    (rx_valid_i),
      .rx_data_i     (rx_data_i),
      .rx_side_i     (rx_side_i),
      .rx_crd_valid_o(rx_crd_valid_o),
      .rx_crd_o      (rx_crd_o),
      .tx_valid_o    (tx_valid_o),
      .tx_data_o     (tx_data_o),
      .tx_side_o     (tx_side_o),
      .tx_crd_valid_i(tx_crd_valid_i),
      .tx_crd_i      (tx_crd_i),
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

endmodule
