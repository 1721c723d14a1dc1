// Turns of the aged classes of an allocator pair
//
// A class whose aged head has room at every aged grant of its pair is
// granted at the latest on the fourth of them. The count starts again when
// the class is granted on the pair, and at an aged grant of the pair at which
// the class has no aged head with room. The terms are the allocator's own,
// so the bind reads them from inside it. The first fabric stage binds it too,
// on its (input, path) pairs.
module csw_alloc_turn_props
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN  = 16,
    parameter int unsigned NUM_OUT = 16
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic [NUM_OUT-1:0][ NUM_IN-1:0]                  out_gnt_i,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0][NUM_CLASSES-1:0] fits_aged_i,
    input logic [ NUM_IN-1:0][NUM_OUT-1:0][      CLS_W-1:0] pair_cls_i
);

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_cls
        logic aged_grant;
        logic [2:0] passed_q;

        assign aged_grant = out_gnt_i[o][i] && fits_aged_i[i][o] != '0;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            passed_q <= '0;
          end else if (aged_grant && (!fits_aged_i[i][o][c] || pair_cls_i[i][o] == CLS_W'(c))) begin
            passed_q <= '0;
          end else if (aged_grant && passed_q != 3'd4) begin
            passed_q <= passed_q + 1'b1;
          end
        end

        AgedClassTakesTurn :
        assert property (@(posedge clk_i) disable iff (!rst_ni) passed_q < 3'd4);
      end
    end
  end

endmodule
