// Filter array error injection, bound into every filter bank of the switch.
// The slice of a bank is the first index in its instance path.
module csw_tb_sf_probe
  import csw_tb_pkg::*;
(
    input logic clk_i
);

  int slice;

  initial begin
    string path;
    path = $sformatf("%m");
    slice = -1;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") begin
        slice = path.substr(i + 1, i + 1).atoi();
        break;
      end
    end
  end

  always @(posedge clk_i) begin
    for (int i = 0; i < csw_sf_inject::slice_q.size(); i++) begin
      if (csw_sf_inject::slice_q[i] != slice) continue;
      csw_sf_bank.inject(csw_sf_inject::sub_q[i], csw_sf_inject::row_q[i],
                         csw_sf_inject::mask_q[i]);
      csw_sf_inject::slice_q.delete(i);
      csw_sf_inject::sub_q.delete(i);
      csw_sf_inject::row_q.delete(i);
      csw_sf_inject::mask_q.delete(i);
      i--;
    end
  end
endmodule
