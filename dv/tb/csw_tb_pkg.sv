// Testbench classes of the switch
package csw_tb_pkg;
  import csw_pkg::*;

  localparam int unsigned TB_FLIT_W = 512;
  typedef logic [TB_FLIT_W-1:0] flit_t;

  // Testbench messages carry a tag in header-flit bits 159:128, which the
  // switch must carry unchanged. Bits 175:160 hold a check word so that a
  // header flit made by the switch is never taken for a tagged one.
  localparam int unsigned TAG_LSB = 128;
  localparam logic [15:0] TAG_MARK = 16'hC5A7;

  // Pins driven by the testbench, per port
  typedef struct {
    logic  rx_valid;
    flit_t rx_data;
    side_t rx_side;
    logic  tx_crd_valid;
    crd_t  tx_crd;
    logic  link_ready;
  } port_in_t;

  // Pins driven by the switch, per port
  typedef struct {
    logic  tx_valid;
    flit_t tx_data;
    side_t tx_side;
    logic  rx_crd_valid;
    crd_t  rx_crd;
    logic  link_ready;
  } port_out_t;

  typedef struct {
    logic        psel;
    logic        penable;
    logic        pwrite;
    logic [15:0] paddr;
    logic [31:0] pwdata;
  } apb_in_t;

  typedef struct {
    logic        pready;
    logic        pslverr;
    logic [31:0] prdata;
  } apb_out_t;

  // Register offsets and fields, taken from the C register header
  import "DPI-C" function int csw_reg_id();
  import "DPI-C" function int csw_reg_build0();
  import "DPI-C" function int csw_reg_build1();
  import "DPI-C" function int csw_reg_class_weight();
  import "DPI-C" function int csw_reg_age_limit();
  import "DPI-C" function int csw_reg_head_timeout();
  import "DPI-C" function int csw_reg_trk_timeout();
  import "DPI-C" function int csw_reg_crd_timeout();
  import "DPI-C" function int csw_reg_crd_stalled();
  import "DPI-C" function int csw_reg_err_status();
  import "DPI-C" function int csw_reg_err_irq_en();
  import "DPI-C" function int csw_reg_err_cap_info();
  import "DPI-C" function int csw_reg_err_cap_hdr(input int word);
  import "DPI-C" function int csw_reg_err_count(input int etype);
  import "DPI-C" function int csw_reg_route(input int dst);
  import "DPI-C" function int csw_reg_port_rx_flits(input int port);
  import "DPI-C" function int csw_reg_port_tx_flits(input int port);
  import "DPI-C" function int csw_id_value();
  import "DPI-C" function int csw_route_pack(input int cand0, input int cand1, input int cand2,
                                             input int cand3, input int valid);
  import "DPI-C" function int csw_cap_info_type(input int value);
  import "DPI-C" function int csw_cap_info_port(input int value);
  import "DPI-C" function int csw_cap_info_tx(input int value);
  import "DPI-C" function int csw_cap_info_class(input int value);
  import "DPI-C" function int csw_cap_info_valid(input int value);
  import "DPI-C" function int csw_reg_agent(input int index);
  import "DPI-C" function int csw_reg_sf_ctrl();
  import "DPI-C" function int csw_reg_sf_status();
  import "DPI-C" function int csw_build0_pack(input int ports, input int vcs, input int wide,
                                              input int multistage, input int agents);

  // Error type of a credit stall on tx (interface specification, Errors)
  localparam int CRD_STALL_ERR = 9;
  // A stall event shows in the error registers from the fourth cycle after
  // the cycle in which it is logged (interface specification, Credit stall)
  localparam int STALL_SHOW_CYCLES = 4;

  typedef class csw_env;

  `include "csw_tb_util.svh"
  `include "csw_tb_model.svh"
  `include "csw_tb_port.svh"
  `include "csw_tb_apb.svh"
  `include "csw_tb_devices.svh"
  `include "csw_tb_coh.svh"
  `include "csw_tb_env.svh"
  `include "csw_tb_tasks.svh"
  `include "csw_tests_coh.svh"
  `include "csw_tests.svh"
  `include "csw_tests_fab.svh"
  `include "csw_tests_fence.svh"
  `include "csw_tests_aged.svh"
  `include "csw_tests_border.svh"
  `include "csw_tests_review.svh"

endpackage
