// Checks of the egress per-VC queues that the proofs and the simulator share
//
// Every flit pushed on a VC leaves that VC once, in push order, with the data,
// source and length it came with. The proof follows one flit that its wrapper
// picks (watch_i), and the simulator follows every flit with model queues.
module csw_egress_buf_props
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_VCS = 2,
    parameter  int unsigned FLIT_W  = 8,
    parameter  int unsigned SLOTS   = 4,
    localparam int unsigned COUNT_W = $clog2(SLOTS + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               watch_i,
    input logic               write_i,
    input logic [ FLIT_W-1:0] write_data_i,
    input logic [  LEN_W-1:0] write_len_i,
    input logic [ PORT_W-1:0] write_src_i,
    input logic [NUM_VCS-1:0] push_i,
    input logic [NUM_VCS-1:0] pop_i,
    input logic               pop_read_i,
    input logic [ FLIT_W-1:0] read_data_o,
    input logic [ PORT_W-1:0] read_src_o,
    input logic [NUM_VCS-1:0] nonempty_o,
    input logic [  LEN_W-1:0] head_len_o  [NUM_VCS]
);

  // Flits queued per VC, from push and pop alone
  logic [NUM_VCS-1:0][COUNT_W:0] queued_q;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        queued_q[vc] <= '0;
      end else begin
        queued_q[vc] <= queued_q[vc] + (COUNT_W + 1)'(push_i[vc]) - (COUNT_W + 1)'(pop_i[vc]);
      end
    end

    NonemptyIffQueued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) nonempty_o[vc] == (queued_q[vc] != '0));
  end

`ifdef FORMAL

  // One watched flit: its VC, the flits ahead of it there, and its fields
  logic watching_q, seen_q, check_read_q;
  logic [NUM_VCS-1:0] vc_hot_q;
  logic [COUNT_W:0] ahead_q, queued_watched;
  logic [FLIT_W-1:0] data_q;
  logic [PORT_W-1:0] src_q;
  logic [LEN_W-1:0] len_q, head_len;
  logic watched_leaves;

  always_comb begin
    queued_watched = '0;
    head_len = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      queued_watched |= vc_hot_q[vc] ? queued_q[vc] : '0;
      head_len |= vc_hot_q[vc] ? head_len_o[vc] : '0;
    end
  end

  assign watched_leaves = watching_q && (pop_i & vc_hot_q) != '0 && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q <= 1'b0;
      seen_q <= 1'b0;
      check_read_q <= 1'b0;
      vc_hot_q <= '0;
      ahead_q <= '0;
      data_q <= '0;
      src_q <= '0;
      len_q <= '0;
    end else begin
      check_read_q <= watched_leaves && pop_read_i;
      if (watching_q) begin
        if ((pop_i & vc_hot_q) != '0) begin
          ahead_q <= ahead_q - 1'b1;
        end
        if (watched_leaves) begin
          watching_q <= 1'b0;
        end
      end else if (!seen_q && push_i != '0 && watch_i) begin
        watching_q <= 1'b1;
        seen_q <= 1'b1;
        vc_hot_q <= push_i;
        ahead_q <= '0;
        for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
          if (push_i[vc]) begin
            ahead_q <= queued_q[vc] - (COUNT_W + 1)'(pop_i[vc]);
          end
        end
        data_q <= write_data_i;
        src_q  <= write_src_i;
        len_q  <= write_len_i;
      end
    end
  end

  WatchedInside :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !watching_q || ahead_q < queued_watched);
  WatchedHeadLen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(watching_q && ahead_q == '0) || head_len == len_q);
  WatchedReadIntact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !check_read_q || (read_data_o == data_q && read_src_o == src_q));

`else

  // Every flit against model queues
  typedef struct packed {
    logic [FLIT_W-1:0] data;
    logic [PORT_W-1:0] src;
    logic [LEN_W-1:0]  len;
  } flit_t;

  flit_t model[NUM_VCS][$];
  flit_t popped;
  logic [NUM_VCS-1:0] model_nonempty;
  logic [FLIT_W+PORT_W-1:0] taken, read_out;

  assign taken = {popped.data, popped.src};
  assign read_out = {read_data_o, read_src_o};

  always_comb begin
    popped = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      model_nonempty[vc] = model[vc].size() != 0;
      if (pop_i[vc] && model[vc].size() != 0) begin
        popped = model[vc][0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        model[vc].delete();
      end
    end else begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (pop_i[vc] && model[vc].size() != 0) begin
          void'(model[vc].pop_front());
        end
        if (push_i[vc]) begin
          model[vc].push_back('{data: write_data_i, src: write_src_i, len: write_len_i});
        end
      end
    end
  end

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_model
    flit_t head;

    always_comb begin
      head = model[vc].size() != 0 ? model[vc][0] : '0;
    end

    HeadLenAsPushed :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        model_nonempty[vc] |-> head_len_o[vc] == head.len);
  end

  PopHasFlit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pop_i & ~model_nonempty) == '0);
  ReadAsPushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_read_i |=> read_out == $past(taken));

`endif

endmodule
