// Checks of the switch allocator that the proofs and the simulator share
//
// Every output is granted to at most one input per cycle. A grant of a
// message with len payload flits reserves its input and its output for the
// next len cycles, so no other message is granted to that output (on any VC)
// before the tail has been streamed, and the message keeps the output and VC
// of its grant from head to tail.
module csw_alloc_props
  import csw_pkg::*;
#(
    parameter int unsigned NUM_IN = 16,
    parameter int unsigned NUM_OUT = 16,
    parameter int unsigned VCS_PER_CLASS = 2
) (
    input logic       clk_i,
    input logic       rst_ni,
    input alloc_req_t req_i [ NUM_IN][NUM_CLASSES][NUM_OUT],
    input alloc_gnt_t gnt_o [ NUM_IN]
);

  // Grants per output, and the length of each input's grant
  logic [NUM_OUT-1:0][NUM_IN-1:0] gnt_at_out;
  logic [NUM_OUT-1:0] out_granted;
  logic [NUM_IN-1:0][LEN_W-1:0] gnt_len;
  logic [NUM_IN-1:0] vc_in_range;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      gnt_len[i] = '0;
      for (int unsigned o = 0; o < NUM_OUT; o++) begin
        gnt_at_out[o][i] = gnt_o[i].valid && gnt_o[i].port == PORT_W'(o);
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          if (gnt_at_out[o][i] && gnt_o[i].cls == cls_e'(c)) begin
            gnt_len[i] = req_i[i][c][o].len;
          end
        end
      end
      vc_in_range[i] = !gnt_o[i].valid ||
          (32'(gnt_o[i].port) < NUM_OUT && 32'(gnt_o[i].vc) < VCS_PER_CLASS);
    end
    for (int unsigned o = 0; o < NUM_OUT; o++) begin
      out_granted[o] = gnt_at_out[o] != '0;
    end
  end

  // Message being streamed by each input, with the flits left after this
  // cycle and its output
  logic [NUM_IN-1:0][LEN_W-1:0] left_q;
  logic [NUM_IN-1:0][PORT_W-1:0] port_q;

  for (genvar i = 0; i < NUM_IN; i++) begin : g_in
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        left_q[i] <= '0;
        port_q[i] <= '0;
      end else if (gnt_o[i].valid) begin
        left_q[i] <= gnt_len[i];
        port_q[i] <= gnt_o[i].port;
      end else if (left_q[i] != '0) begin
        left_q[i] <= left_q[i] - 1'b1;
      end
    end

    GrantVcInRange :
    assert property (@(posedge clk_i) disable iff (!rst_ni) vc_in_range[i]);

    // Another message on the same output, or the same input, while this one
    // still streams
    logic [NUM_IN-1:0] clash;

    always_comb begin
      for (int unsigned j = 0; j < NUM_IN; j++) begin
        clash[j] = left_q[i] != '0 && gnt_o[j].valid && (j == i || gnt_o[j].port == port_q[i]);
      end
    end

`ifdef FORMAL
    MessageKeepsOutput :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clash == '0);
`else
    MessageKeepsOutput :
    assert property (@(posedge clk_i) disable iff (!rst_ni) left_q[i] != '0 |-> clash == '0);
`endif
  end

  for (genvar o = 0; o < NUM_OUT; o++) begin : g_out
    OneInputPerOutput :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (gnt_at_out[o] & (gnt_at_out[o] - 1'b1)) == '0);
  end

endmodule
