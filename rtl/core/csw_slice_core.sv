// Coherence slice core: filter pipeline and coherence tracker of one bank
//
// Operations from the ports enter a five-stage pipeline (arbitrate, read,
// check, decide, write) that reads the set's row of the filter bank, searches
// the tracker by line, and in the decide stage updates the row, the tracker
// and the pending table together. Releases and generated responses leave
// through queues whose room is reserved when the operation is started.
`include "csw_assert.svh"

module csw_slice_core
  import csw_pkg::*;
#(
    parameter int unsigned SLICE      = 0,
    parameter int unsigned FLIT_W     = 512,
    parameter int unsigned SF_ENTRIES = 131072,
    parameter int unsigned NUM_AGENTS = 16
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Operations
    input  coh_op_t                           upd_op_i,
    output logic                              upd_ready_o,
    input  coh_op_t                           snp_op_i,
    output logic                              snp_ready_o,
    input  coh_op_t                           lkp_op_i,
    output logic                              lkp_ready_o,
    // Configuration and status
    input  agent_cfg_t    [MAX_AGENTS-1:0]    agent_cfg_i,
    input  logic                              sf_bcast_i,
    input  logic                              sf_init_i,
    output logic                              sf_init_done_o,
    output logic                              sf_uncorr_o,
    output logic                              sf_bi_timeout_o,
    input  logic          [            15:0]  trk_timeout_i,
    input  logic                              tick_i,
    output err_evt_t                          err_evt_o,
    // Releases
    output slice_rel_t                        rel_o,
    input  logic                              rel_ready_i,
    // Multicast engine
    output mc_load_t                          mc_load_o,
    output mc_cancel_t                        mc_cancel_o,
    input  mc_cancelled_t                     mc_cancelled_i,
    // Generated responses
    output gen_msg_t                          gen_o,
    input  logic                              gen_ready_i
);

  // Interface stub: accepts nothing and drives every output idle
  assign upd_ready_o     = 1'b0;
  assign snp_ready_o     = 1'b0;
  assign lkp_ready_o     = 1'b0;
  assign sf_init_done_o  = 1'b0;
  assign sf_uncorr_o     = 1'b0;
  assign sf_bi_timeout_o = 1'b0;
  assign err_evt_o       = '0;
  assign rel_o           = '0;
  assign mc_load_o       = '0;
  assign mc_cancel_o     = '0;
  assign gen_o           = '0;

  logic unused_inputs;
  assign unused_inputs = ^{upd_op_i, snp_op_i, lkp_op_i, agent_cfg_i, sf_bcast_i, sf_init_i,
                           trk_timeout_i, tick_i, rel_ready_i, mc_cancelled_i, gen_ready_i};

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, SLICE < NUM_SLICES && NUM_AGENTS <= MAX_AGENTS &&
                   SF_ENTRIES >= 16384 && (SF_ENTRIES & (SF_ENTRIES - 1)) == 0)

endmodule
