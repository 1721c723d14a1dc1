// Checks of a fabric element input that the proofs and the simulator share
//
// A message completes in the cycle after its tail arrives, may be granted
// then, and otherwise joins the queue of its (class, output), whose head is
// offered to the allocator until it is granted, once. A
// granted message leaves as len + 1 consecutive flits, header first, with the
// class, VC and output of its grant, so no other message interleaves with it.
// It starts in the cycle after its grant, or in its grant cycle where the
// input says it crosses (cross_i). Within a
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
    input alloc_req_t              arrival_o,
    input alloc_gnt_t              gnt_i,
    input logic                    cross_i,
    input fab_meta_t               rd_meta_o,
    input logic       [FLIT_W-1:0] rd_data_o,
    input logic       [ OUT_W-1:0] rd_out_o
);

  // The link one cycle late, as the input takes it
  fab_meta_t link_meta_q;
  logic [FLIT_W-1:0] link_data_q;
  logic [OUT_W-1:0] link_tag_q;
  logic link_watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_meta_q  <= '0;
      link_data_q  <= '0;
      link_tag_q   <= '0;
      link_watch_q <= 1'b0;
    end else begin
      link_meta_q  <= in_meta_i;
      link_data_q  <= in_data_i;
      link_tag_q   <= in_tag_i;
      link_watch_q <= watch_i;
    end
  end

  // Queue of the arriving flit's message
  logic arrive, arrive_last;
  logic [Q_W-1:0] open_q_idx_q, arrive_q_idx, gnt_q_idx;
  logic [LEN_W-1:0] open_len_q, arrive_len;
  logic [LEN_W-1:0] flit_idx_q, arrive_flit_idx;
  hdr_t in_hdr;

  assign arrive = link_meta_q.valid;
  assign arrive_last = arrive && link_meta_q.last;
  assign in_hdr = hdr_t'(link_data_q[HDR_W-1:0]);
  assign arrive_q_idx = link_meta_q.head ? Q_W'({link_meta_q.cls, link_tag_q}) : open_q_idx_q;
  assign arrive_len = link_meta_q.head ? in_hdr.len : open_len_q;
  assign arrive_flit_idx = link_meta_q.head ? '0 : flit_idx_q;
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
        req_o[q/NUM_OUT][q%NUM_OUT].valid == (waiting_q[q] != '0));
    GrantHasMessage :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !taken || waiting_q[q] != '0 || done);
  end

  // The granted message's stream, whose header crosses at once when the
  // input says so
  logic stream_q, stream_head_q;
  logic [LEN_W-1:0] stream_left_q, gnt_len;
  alloc_gnt_t stream_gnt_q;
  logic stream_ok, cross_now, cross_ok;

  assign gnt_len = req_o[gnt_i.cls][OUT_W'(gnt_i.port)].valid ?
      req_o[gnt_i.cls][OUT_W'(gnt_i.port)].len : arrival_o.len;
  assign cross_now = gnt_i.valid && cross_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_q      <= 1'b0;
      stream_head_q <= 1'b0;
      stream_left_q <= '0;
      stream_gnt_q  <= '0;
    end else if (gnt_i.valid) begin
      stream_q      <= !cross_i || gnt_len != '0;
      stream_head_q <= !cross_i;
      stream_left_q <= gnt_len - LEN_W'(cross_i);
      stream_gnt_q  <= gnt_i;
    end else if (stream_q && stream_left_q != '0) begin
      stream_head_q <= 1'b0;
      stream_left_q <= stream_left_q - 1'b1;
    end else begin
      stream_q <= 1'b0;
    end
  end

  assign stream_ok = rd_meta_o.valid == (stream_q || cross_now) && (!stream_q ||
      (rd_meta_o.head == stream_head_q && rd_meta_o.last == (stream_left_q == '0) &&
       rd_meta_o.cls == stream_gnt_q.cls && rd_meta_o.vc == stream_gnt_q.vc &&
       rd_out_o == OUT_W'(stream_gnt_q.port)));
  assign cross_ok = !cross_now || (!stream_q && rd_meta_o.head && rd_meta_o.last == (gnt_len == '0) &&
      rd_meta_o.cls == gnt_i.cls && rd_meta_o.vc == gnt_i.vc && rd_out_o == OUT_W'(gnt_i.port));

  StreamWhole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_ok);
  CrossWhole :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cross_ok);

`ifdef FORMAL

  // One watched flit: its queue, its place in its message, the messages
  // ahead of its own in the queue, and its data
  logic watching_q, seen_q, whole_q, out_q;
  logic [Q_W-1:0] watch_q_idx_q;
  logic [LEN_W-1:0] watch_idx_q;
  logic [CNT_W-1:0] ahead_q;
  logic [FLIT_W-1:0] watch_data_q;
  logic [LEN_W-1:0] out_idx_q;
  logic watch_start, start_pop, watch_tail, watch_taken, watch_go;
  logic [LEN_W-1:0] watch_idx_now;
  logic [FLIT_W-1:0] watch_data_now;

  assign watch_start = !seen_q && arrive && watch_i;
  assign start_pop = gnt_i.valid && gnt_q_idx == arrive_q_idx;
  assign watch_tail = watching_q && !whole_q && arrive_last;
  assign watch_taken = watching_q && !out_q && gnt_i.valid && gnt_q_idx == watch_q_idx_q;
  assign watch_idx_now = watch_start ? arrive_flit_idx : watch_idx_q;
  assign watch_data_now = watch_start ? link_data_q : watch_data_q;

  // Granted in its own tail's arrival cycle when nothing waits ahead, or
  // later once the messages ahead have gone
  assign watch_go = watch_start ? start_pop && waiting_q[arrive_q_idx] == '0 :
      watch_taken && ahead_q == '0;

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
    end else begin
      if (watch_start) begin
        watching_q    <= 1'b1;
        seen_q        <= 1'b1;
        whole_q       <= link_meta_q.last;
        watch_q_idx_q <= arrive_q_idx;
        watch_idx_q   <= arrive_flit_idx;
        watch_data_q  <= link_data_q;
        ahead_q       <= waiting_q[arrive_q_idx] - CNT_W'(start_pop);
      end else if (watching_q && !out_q) begin
        if (watch_tail) begin
          whole_q <= 1'b1;
        end
        if (watch_taken) begin
          ahead_q <= ahead_q - 1'b1;
        end
      end else if (out_q) begin
        out_idx_q <= out_idx_q + 1'b1;
        if (out_idx_q == watch_idx_q) begin
          watching_q <= 1'b0;
          out_q      <= 1'b0;
        end
      end
      if (watch_go) begin
        out_q     <= !(cross_i && watch_idx_now == '0);
        watching_q <= !(cross_i && watch_idx_now == '0);
        ahead_q   <= '0;
        out_idx_q <= LEN_W'(cross_i);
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
  WatchedCrossIntact :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(watch_go && cross_i && watch_idx_now == '0) || rd_data_o == watch_data_now);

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
        if (link_meta_q.head) begin
          open_flits.delete();
        end
        open_flits.push_back(link_data_q);
        if (link_meta_q.last) begin
          model[arrive_q_idx].push_back(open_flits);
        end
      end
      if (gnt_i.valid && model[gnt_q_idx].size() != 0) begin
        out_flits = model[gnt_q_idx].pop_front();
        if (cross_i) begin
          void'(out_flits.pop_front());
        end
      end
    end
  end

  // A crossing header is the first flit of the message completing now
  always_comb begin
    if (cross_now) begin
      if (model[gnt_q_idx].size() != 0) begin
        expected = model[gnt_q_idx][0][0];
      end else if (link_meta_q.head) begin
        expected = link_data_q;
      end else begin
        expected = open_flits.size() != 0 ? open_flits[0] : '0;
      end
      data_ok = rd_data_o == expected;
    end else begin
      expected = out_flits.size() != 0 ? out_flits[0] : '0;
      data_ok  = out_flits.size() != 0 && rd_data_o == expected;
    end
  end

  FlitsInOrder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_meta_o.valid |-> data_ok);

`endif

endmodule
