// Operations taken by a slice core, bound into every core. Only the three
// operation inputs of the core are watched, so a pass that the core starts
// from its own pending table or timeout work is not seen.
module csw_tb_sf_pass_probe
  import csw_pkg::*;
  import csw_tb_pkg::*;
#(
    parameter int SLICE = 0
) (
    input logic clk_i,
    input logic upd_valid_i,
    input logic upd_ready_i,
    input logic snp_valid_i,
    input logic snp_ready_i,
    input logic              lkp_valid_i,
    input logic              lkp_ready_i,
    input logic [ADDR_W-1:0] lkp_addr_i
);

  longint cycle = 0;

  always @(posedge clk_i) begin
    if (csw_sf_passes::enabled) begin
      if (upd_valid_i === 1'b1 && upd_ready_i === 1'b1) csw_sf_passes::seen(SLICE, cycle, PASS_UPDATE, '0);
      if (snp_valid_i === 1'b1 && snp_ready_i === 1'b1) csw_sf_passes::seen(SLICE, cycle, PASS_SNOOP, '0);
      if (lkp_valid_i === 1'b1 && lkp_ready_i === 1'b1) csw_sf_passes::seen(SLICE, cycle, PASS_LOOKUP, lkp_addr_i);
      if ((upd_valid_i === 1'b1 || snp_valid_i === 1'b1 || lkp_valid_i === 1'b1) &&
          !(upd_valid_i === 1'b1 && upd_ready_i === 1'b1) &&
          !(snp_valid_i === 1'b1 && snp_ready_i === 1'b1) &&
          !(lkp_valid_i === 1'b1 && lkp_ready_i === 1'b1)) begin
        csw_sf_passes::waited(SLICE, cycle);
      end
    end
    cycle++;
    if (SLICE == 0) csw_sf_passes::now = cycle;
  end

endmodule
