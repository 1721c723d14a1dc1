// Filter array error injection, bound into every filter bank of the switch.
// The slice of a bank is the first index in its instance path, and the
// stored bits are flipped in the RAM models of the bank's sub-banks.
module csw_tb_sf_probe
  import csw_tb_pkg::*;
(
    input logic clk_i
);

  int    slice;
  string bank_path;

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
    // In the coverage build %m also names the unnamed block of this initial,
    // so the bank is the path before the probe's own instance name
    bank_path = path;
    for (int i = 0; i + 10 < path.len(); i++) begin
      if (path.substr(i, i + 10) == ".u_sf_probe") begin
        bank_path = path.substr(0, i - 1);
        break;
      end
    end
  end

  always @(posedge clk_i) begin
    for (int i = 0; i < csw_sf_inject::slice_q.size(); i++) begin
      string ram;
      if (csw_sf_inject::slice_q[i] != slice) continue;
      ram = $sformatf("%s.g_sub[%0d].u_ram", bank_path, csw_sf_inject::sub_q[i]);
      if (csw_ram_model_pkg::flip(ram, csw_sf_inject::row_q[i], csw_sf_inject::mask_q[i]) == 0) begin
        $error("no RAM model took a flip of row %0d in %s", csw_sf_inject::row_q[i], ram);
      end
      csw_sf_inject::slice_q.delete(i);
      csw_sf_inject::sub_q.delete(i);
      csw_sf_inject::row_q.delete(i);
      csw_sf_inject::mask_q.delete(i);
      i--;
    end
  end
endmodule
