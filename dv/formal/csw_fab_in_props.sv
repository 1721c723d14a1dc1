// Checks of a fabric element input that the proofs and the simulator share
//
// A message joins the queue of its (class, output) when its tail arrives and
// is offered to the allocator until it is granted, once. A granted message
// leaves as len + 1 consecutive flits, header first, with the class, VC and
// output of its grant, so no other message interleaves with it. Within a
// queue messages leave in arrival order with the data they came with. The
// proof follows one flit that its wrapper picks (watch_i), and the simulator
// follows every message with model queues.
module csw_fab_in_props
  import csw_pkg::*;
#(
    parameter  int unsigned FLIT_W  = 256,
    parameter  int unsigned DEPTH   = EBUF_DEPTH,
    parameter  int unsigned NUM_OUT = 8,
    localparam int unsigned OUT_W   = $clog2(NUM_OUT),
    localparam int unsigned NUM_Q   = NUM_CLASSES * NUM_OUT,
    localparam int unsigned Q_W     = CLS_W + OUT_W,
    localparam int unsigned CNT_W   = $clog2(DEPTH + 1)
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    watch_i,
    input fab_meta_t               in_meta_i,
    input logic       [FLIT_W-1:0] in_data_i,
    input logic       [ OUT_W-1:0] in_tag_i,
    input alloc_req_t              req_o      [NUM_CLASSES][NUM_OUT],
    input alloc_gnt_t              gnt_i,
    input fab_meta_t               rd_meta_o,
    input logic       [FLIT_W-1:0] rd_data_o,
    input logic       [ OUT_W-1:0] rd_out_o
);

  // Queue of the arriving flit's message
  logic arrive, arrive_last;
  logic [Q_W-1:0] open_q_idx_q, arrive_q_idx, gnt_q_idx;
  logic [LEN_W-1:0] open_len_q, arrive_len;
  logic [LEN_W-1:0] flit_idx_q, arrive_flit_idx;
  hdr_t in_hdr;

  assign arrive = in_meta_i.valid;
  assign arrive_last = arrive && in_meta_i.last;
  assign in_hdr = hdr_t'(in_data_i[HDR_W-1:0]);
  assign arrive_q_idx = in_meta_i.head ? Q_W'({in_meta_i.cls, in_tag_i}) : open_q_idx_q;
  assign arrive_len = in_meta_i.head ? in_hdr.len : open_len_q;
  assign arrive_flit_idx = in_meta_i.head ? '0 : flit_idx_q;
  assign gnt_q_idx = Q_W'({gnt_i.cls, OUT_W'(gnt_i.port)});

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q_idx_q <= '0;
      open_len_q   <= '0;
      flit_idx_q   <= '0;
    end else if (arrive) begin
      open_q_idx_q <= arrive_q_idx;
      open_len_q   <= arrive_len;
      flit_idx_q   <= arrive_flit_idx + 1'b1;
    end
  end

  // Whole messages waiting per queue
  logic [NUM_Q-1:0][CNT_W-1:0] waiting_q;

  for (genvar q = 0; q < NUM_Q; q++) begin : g_queue
    logic done, taken;

    assign done  = arrive_last && arrive_q_idx == Q_W'(q);
    assign taken = gnt_i.valid && gnt_q_idx == Q_W'(q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        waiting_q[q] <= '0;
      end else begin
        waiting_q[q] <= waiting_q[q] + CNT_W'(done) - CNT_W'(taken);
      end
    end

    RequestWhileWaiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_o[q/NUM_OUT][q%NUM_OUT].valid == (waiting_q[q] != '0 || done));
    GrantHasMessage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !taken || waiting_q[q] != '0 || done);
  end

  // The granted message's stream
  logic stream_q, stream_head_q;
  logic [LEN_W-1:0] stream_left_q;
  alloc_gnt_t stream_gnt_q;
  logic stream_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q      <= 1'b0;
      stream_head_q <= 1'b0;
      stream_left_q <= '0;
      stream_gnt_q  <= '0;
    end else if (gnt_i.valid) begin
      stream_q      <= 1'b1;
      stream_head_q <= 1'b1;
      stream_left_q <= req_o[gnt_i.cls][OUT_W'(gnt_i.port)].len;
      stream_gnt_q  <= gnt_i;
    end else if (stream_q && stream_left_q != '0) begin
      stream_head_q <= 1'b0;
      stream_left_q <= stream_left_q - 1'b1;
    end else begin
      stream_q <= 1'b0;
    end
  end

  assign stream_ok = rd_meta_o.valid == stream_q && (!stream_q ||
      (rd_meta_o.head == stream_head_q && rd_meta_o.last == (stream_left_q == '0) &&
       rd_meta_o.cls == stream_gnt_q.cls && rd_meta_o.vc == stream_gnt_q.vc &&
       rd_out_o == OUT_W'(stream_gnt_q.port)));

  StreamWhole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_ok);

`ifdef FORMAL

  // One watched flit: its queue, its place in its message, the messages
  // ahead of its own in the queue, and its data
  logic watching_q, seen_q, whole_q, out_q;
  logic [Q_W-1:0] watch_q_idx_q;
  logic [LEN_W-1:0] watch_idx_q;
  logic [CNT_W-1:0] ahead_q;
  logic [FLIT_W-1:0] watch_data_q;
  logic [LEN_W-1:0] out_idx_q;
  logic watch_start, start_pop, watch_tail, watch_taken;

  assign watch_start = !seen_q && arrive && watch_i;
  assign start_pop = gnt_i.valid && gnt_q_idx == arrive_q_idx;
  assign watch_tail = watching_q && !whole_q && arrive_last;
  assign watch_taken = watching_q && !out_q && gnt_i.valid && gnt_q_idx == watch_q_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watching_q    <= 1'b0;
      seen_q        <= 1'b0;
      whole_q       <= 1'b0;
      out_q         <= 1'b0;
      watch_q_idx_q <= '0;
      watch_idx_q   <= '0;
      ahead_q       <= '0;
      watch_data_q  <= '0;
      out_idx_q     <= '0;
    end else if (watch_start) begin
      watching_q    <= 1'b1;
      seen_q        <= 1'b1;
      whole_q       <= in_meta_i.last;
      watch_q_idx_q <= arrive_q_idx;
      watch_idx_q   <= arrive_flit_idx;
      watch_data_q  <= in_data_i;
      out_idx_q     <= '0;
      // Granted in its own tail's arrival cycle when nothing waits ahead
      if (start_pop && waiting_q[arrive_q_idx] == '0) begin
        out_q   <= 1'b1;
        ahead_q <= '0;
      end else begin
        ahead_q <= waiting_q[arrive_q_idx] - CNT_W'(start_pop);
      end
    end else if (watching_q && !out_q) begin
      if (watch_tail) begin
        whole_q <= 1'b1;
      end
      if (watch_taken && ahead_q == '0) begin
        out_q <= 1'b1;
      end else if (watch_taken) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end else if (out_q) begin
      out_idx_q <= out_idx_q + 1'b1;
      if (out_idx_q == watch_idx_q) begin
        watching_q <= 1'b0;
        out_q      <= 1'b0;
      end
    end
  end

  // Before its tail the watched message is not in its queue yet, and after
  // it the message stays there behind the ones ahead
  WatchedOpen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(watching_q && !whole_q && !out_q) || ahead_q == waiting_q[watch_q_idx_q]);
  WatchedWaits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(watching_q && whole_q && !out_q) || ahead_q < waiting_q[watch_q_idx_q]);
  WatchedIntact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(out_q && out_idx_q == watch_idx_q) || rd_data_o == watch_data_q);

`else

  // Every message against model queues
  typedef logic [FLIT_W-1:0] flits_t[$];

  flits_t open_flits;
  flits_t model[NUM_Q][$];
  flits_t out_flits;
  logic [FLIT_W-1:0] expected;
  logic data_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_flits.delete();
      out_flits.delete();
      for (int unsigned q = 0; q < NUM_Q; q++) begin
        model[q].delete();
      end
    end else begin
      if (rd_meta_o.valid && out_flits.size() != 0) begin
        void'(out_flits.pop_front());
      end
      if (arrive) begin
        if (in_meta_i.head) begin
          open_flits.delete();
        end
        open_flits.push_back(in_data_i);
        if (in_meta_i.last) begin
          model[arrive_q_idx].push_back(open_flits);
        end
      end
      if (gnt_i.valid && model[gnt_q_idx].size() != 0) begin
        out_flits = model[gnt_q_idx].pop_front();
      end
    end
  end

  always_comb begin
    expected = out_flits.size() != 0 ? out_flits[0] : '0;
    data_ok  = out_flits.size() != 0 && rd_data_o == expected;
  end

  FlitsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_meta_o.valid |-> data_ok);

`endif

endmodule
