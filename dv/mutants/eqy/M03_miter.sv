// Miter of the egress buffer against its M03 copy, for a bounded proof
//
// Both copies get the same inputs under the egress's own contract (one-hot
// push and pop, push only with a write, pop only from a non-empty queue) and
// start from reset, which is held in the first cycle only. The queue state and the source of every read
// must agree. The RAM data is left out, because the row does not touch it and
// its unwritten contents are free in each copy.

module csw_egress_buf_miter
  import csw_pkg::*;
#(
    parameter int unsigned NUM_VCS = 2,
    parameter int unsigned FLIT_W  = 8,
    parameter int unsigned SLOTS   = 4
) (
    input logic               clk_i,
    input logic               write_i,
    input logic [ FLIT_W-1:0] write_data_i,
    input logic [  LEN_W-1:0] write_len_i,
    input logic [ PORT_W-1:0] write_src_i,
    input logic [NUM_VCS-1:0] push_i,
    input logic [NUM_VCS-1:0] pop_i,
    input logic               pop_read_i
);

  // Reset in the first cycle. It is a register rather than an assumption,
  // so both copies start from one state by construction.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  logic [ FLIT_W-1:0] unused_gold_data;
  logic [ FLIT_W-1:0] unused_gate_data;
  logic [ PORT_W-1:0] gold_src;
  logic [ PORT_W-1:0] gate_src;
  logic [NUM_VCS-1:0] gold_nonempty;
  logic [NUM_VCS-1:0] gate_nonempty;
  logic [  LEN_W-1:0] gold_len      [NUM_VCS];
  logic [  LEN_W-1:0] gate_len      [NUM_VCS];

  csw_egress_buf_gold #(
      .NUM_VCS(NUM_VCS),
      .FLIT_W (FLIT_W),
      .SLOTS  (SLOTS)
  ) u_gold (
      .clk_i       (clk_i),
      .rst_ni      (started_q),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .write_len_i (write_len_i),
      .write_src_i (write_src_i),
      .push_i      (push_i),
      .pop_i       (pop_i),
      .pop_read_i  (pop_read_i),
      .read_data_o (unused_gold_data),
      .read_src_o  (gold_src),
      .nonempty_o  (gold_nonempty),
      .head_len_o  (gold_len)
  );

  csw_egress_buf_gate #(
      .NUM_VCS(NUM_VCS),
      .FLIT_W (FLIT_W),
      .SLOTS  (SLOTS)
  ) u_gate (
      .clk_i       (clk_i),
      .rst_ni      (started_q),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .write_len_i (write_len_i),
      .write_src_i (write_src_i),
      .push_i      (push_i),
      .pop_i       (pop_i),
      .pop_read_i  (pop_read_i),
      .read_data_o (unused_gate_data),
      .read_src_o  (gate_src),
      .nonempty_o  (gate_nonempty),
      .head_len_o  (gate_len)
  );

  // Contract of the egress
  logic push_ok;
  logic pop_ok;

  assign push_ok = (push_i & (push_i - 1'b1)) == '0 && (push_i == '0 || write_i);
  assign pop_ok = (pop_i & (pop_i - 1'b1)) == '0 && (pop_i & ~gold_nonempty) == '0 &&
      (!pop_read_i || pop_i != '0);

  always_comb begin
    assume (push_ok);
    assume (pop_ok);
  end

  // Outputs agree
  logic lens_match;

  always_comb begin
    lens_match = 1'b1;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      lens_match &= gold_len[vc] == gate_len[vc];
    end
  end

  always_comb begin
    if (started_q) begin
      assert (gold_nonempty == gate_nonempty);
      assert (lens_match);
      assert (gold_src == gate_src);
    end
  end

endmodule
