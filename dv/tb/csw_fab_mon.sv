// Headers entering a fabric element, bound into every element instance

module csw_fab_mon
  import csw_pkg::*;
  import csw_tb_pkg::*;
#(
    parameter int unsigned FLIT_W = 256
) (
    input logic              clk_i,
    input fab_meta_t         in_meta_i[8],
    input logic [FLIT_W-1:0] in_data_i[8]
);

  string element;
  flit_t data;

  initial element = $sformatf("%m");

  always @(posedge clk_i) begin
    for (int i = 0; i < 8; i++) begin
      if (in_meta_i[i].valid === 1'b1 && in_meta_i[i].head === 1'b1) begin
        data = '0;
        data[FLIT_W-1:0] = in_data_i[i];
        csw_fab_paths::seen(element, i, data);
      end
    end
  end

endmodule
