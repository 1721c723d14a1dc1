// Flits entering a fabric element, by input and cycle, bound into every element instance

module csw_fab_flit_mon
  import csw_pkg::*;
  import csw_tb_pkg::*;
(
    input logic      clk_i,
    input fab_meta_t in_meta_i[8]
);

  string element;

  // The instance path without the monitor's own name, as the path monitor
  // gives it
  initial begin
    string path;
    int    cut;
    path = $sformatf("%m");
    cut = path.len();
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == ".") begin
        cut = i;
        break;
      end
    end
    element = path.substr(0, cut - 1);
  end

  // Sampled at the edge that ends the cycle, whose number the testbench
  // loop still holds
  always @(posedge clk_i) begin
    for (int i = 0; i < 8; i++) begin
      if (in_meta_i[i].valid === 1'b1) csw_fab_flits::seen(element, i, csw_log::cycle);
    end
  end

endmodule
