// Proof wrapper of the egress per-VC queues
//
// The inputs follow the egress's contract: one-hot push and pop, push only
// with a write, pop only from a non-empty queue, a read only with a pop, and
// a write only while a slot is free. A slot popped in a cycle is free for a
// write two cycles later, as the allocator's late credit allows.
module csw_egress_buf_formal
  import csw_pkg::*;
#(
    parameter int unsigned NUM_VCS = 2,
    parameter int unsigned FLIT_W  = 4,
    parameter int unsigned SLOTS   = 4
) (
    input logic               clk_i,
    input logic               reset_i,
    input logic               watch_i,
    input logic               write_i,
    input logic [ FLIT_W-1:0] write_data_i,
    input logic [  LEN_W-1:0] write_len_i,
    input logic [ PORT_W-1:0] write_src_i,
    input logic [NUM_VCS-1:0] push_i,
    input logic [NUM_VCS-1:0] pop_i,
    input logic               pop_read_i
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 1);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  logic [ FLIT_W-1:0] read_data;
  logic [ PORT_W-1:0] read_src;
  logic [NUM_VCS-1:0] nonempty;
  logic [  LEN_W-1:0] head_len  [NUM_VCS];

  csw_egress_buf #(
      .NUM_VCS(NUM_VCS),
      .FLIT_W (FLIT_W),
      .SLOTS  (SLOTS)
  ) u_buf (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .write_len_i (write_len_i),
      .write_src_i (write_src_i),
      .push_i      (push_i),
      .pop_i       (pop_i),
      .pop_read_i  (pop_read_i),
      .read_data_o (read_data),
      .read_src_o  (read_src),
      .nonempty_o  (nonempty),
      .head_len_o  (head_len)
  );

  csw_egress_buf_props #(
      .NUM_VCS(NUM_VCS),
      .FLIT_W (FLIT_W),
      .SLOTS  (SLOTS)
  ) u_props (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .watch_i     (watch_i),
      .write_i     (write_i),
      .write_data_i(write_data_i),
      .write_len_i (write_len_i),
      .write_src_i (write_src_i),
      .push_i      (push_i),
      .pop_i       (pop_i),
      .pop_read_i  (pop_read_i),
      .read_data_o (read_data),
      .read_src_o  (read_src),
      .nonempty_o  (nonempty),
      .head_len_o  (head_len)
  );

  // Slots in use, with those popped in the last two cycles still counted,
  // since a popped slot returns to the free map a cycle later and joins the
  // write pick, made a cycle ahead, the cycle after that
  logic [COUNT_W:0] used_q;
  logic [1:0] popped_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= '0;
      popped_q <= '0;
    end else begin
      used_q   <= used_q + (COUNT_W + 1)'(write_i) - (COUNT_W + 1)'(pop_i != '0);
      popped_q <= {popped_q[0], pop_i != '0};
    end
  end

  always_comb begin
    assume ((push_i & (push_i - 1'b1)) == '0 && (pop_i & (pop_i - 1'b1)) == '0);
    assume (write_i == (push_i != '0));
    assume ((pop_i & ~nonempty) == '0);
    assume (!pop_read_i || pop_i != '0);
    assume (!write_i || used_q + (COUNT_W + 1)'(popped_q[0]) + (COUNT_W + 1)'(popped_q[1]) <
            (COUNT_W + 1)'(SLOTS));
  end

endmodule
