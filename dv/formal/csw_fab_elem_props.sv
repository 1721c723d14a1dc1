// Checks of a fabric element at its ports that the proofs and the simulator
// share
//
// Every output link carries whole messages of len + 1 flits in consecutive
// cycles, and class, VC, source and destination stay those of the header, so
// no message interleaves with another on its VC. In the simulator we also
// keep a model queue of header words per (input, class, destination port):
// a header leaving an output must be the oldest of its key at one of the
// inputs, and an empty element holds none. The proof follows one key with
// sequence numbers instead (csw_fab_elem_formal.sv).
//
// An element that holds a flit, has no message arriving and whose downstream
// holds none of its flits must send a flit within DRAIN_GAP cycles. A fenced
// middle element gets no new message, so this is what empties it. It must
// also be empty after EMPTY_BOUND cycles without an arriving message in
// which its downstream has room, which we count as every cycle in which the
// downstream holds at most the flit sent on each output in the cycle before
// (a downstream that returns every credit at once). The default bound is the
// fabric description's, eight full input buffers and 16 cycles.
module csw_fab_elem_props
  import csw_pkg::*;
#(
    parameter  int unsigned FLIT_W      = 256,
    parameter  int unsigned DRAIN_GAP   = 4,
    parameter  int unsigned BUF_DEPTH   = EBUF_DEPTH,
    parameter  int unsigned EMPTY_BOUND = 8 * BUF_DEPTH + 16,
    localparam int unsigned NUM_PORTS   = 8,
    localparam int unsigned TAG_W       = 3,
    localparam int unsigned HELD_W      = 8,
    localparam int unsigned GAP_W       = $clog2(DRAIN_GAP + 1),
    localparam int unsigned WAIT_W      = $clog2(EMPTY_BOUND + 1)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input fab_meta_t              in_meta_i [NUM_PORTS],
    input logic      [FLIT_W-1:0] in_data_i [NUM_PORTS],
    input logic      [ TAG_W-1:0] in_tag_i  [NUM_PORTS],
    input fab_meta_t              out_meta_o[NUM_PORTS],
    input logic      [FLIT_W-1:0] out_data_o[NUM_PORTS],
    input buf_crd_t               buf_crd_i [NUM_PORTS],
    input logic                   empty_o
);

  // Open message of each output link
  hdr_t out_hdr[NUM_PORTS];
  logic [NUM_PORTS-1:0] open_q;
  fab_meta_t first_q[NUM_PORTS];
  logic [LEN_W-1:0] left_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] link_ok;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      out_hdr[o] = hdr_t'(out_data_o[o][HDR_W-1:0]);
      link_ok[o] = 1'b1;
      if (open_q[o]) begin
        link_ok[o] = out_meta_o[o].valid && !out_meta_o[o].head &&
            out_meta_o[o].cls == first_q[o].cls && out_meta_o[o].vc == first_q[o].vc &&
            out_meta_o[o].src_port == first_q[o].src_port &&
            out_meta_o[o].dst_port == first_q[o].dst_port &&
            out_meta_o[o].last == (left_q[o] == LEN_W'(1));
      end else if (out_meta_o[o].valid) begin
        link_ok[o] = out_meta_o[o].head && out_meta_o[o].last == (out_hdr[o].len == '0);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        first_q[o] <= '0;
        left_q[o]  <= '0;
      end
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (out_meta_o[o].valid) begin
          open_q[o] <= !out_meta_o[o].last;
          if (out_meta_o[o].head) begin
            first_q[o] <= out_meta_o[o];
            left_q[o]  <= out_hdr[o].len;
          end else begin
            left_q[o] <= left_q[o] - 1'b1;
          end
        end
      end
    end
  end

  WholeMessages : assert property (@(posedge clk_i) disable iff (!rst_ni) &link_ok);

  // Drain with room downstream. A message still arriving on an input link
  // keeps the element waiting for its tail, so the gap counts only while no
  // input link is open.
  logic [NUM_PORTS-1:0] in_open_q;
  logic [NUM_PORTS-1:0][HELD_W-1:0] held_q;
  logic [GAP_W-1:0] gap_q;
  logic quiet, room, moved;

  always_comb begin
    quiet = 1'b1;
    room  = 1'b1;
    moved = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      quiet &= !in_meta_i[p].valid && !in_open_q[p];
      room  &= held_q[p] == '0;
      moved |= out_meta_o[p].valid;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_open_q <= '0;
      held_q    <= '0;
      gap_q     <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (in_meta_i[p].valid) begin
          in_open_q[p] <= !in_meta_i[p].last;
        end
        held_q[p] <= held_q[p] + HELD_W'(out_meta_o[p].valid) - HELD_W'(buf_crd_i[p].valid);
      end
      if (!empty_o && quiet && room && !moved) begin
        gap_q <= (gap_q == GAP_W'(DRAIN_GAP)) ? gap_q : gap_q + 1'b1;
      end else begin
        gap_q <= '0;
      end
    end
  end

  DrainsWithRoom : assert property (@(posedge clk_i) disable iff (!rst_ni) gap_q < GAP_W'(DRAIN_GAP));

  // Empty time with a prompt downstream. A cycle without room neither
  // counts nor restarts the count, as it only adds to the bound.
  logic [NUM_PORTS-1:0] sent_q;
  logic [WAIT_W-1:0] wait_q;
  logic prompt;

  always_comb begin
    prompt = 1'b1;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      prompt &= held_q[p] <= HELD_W'(sent_q[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
      wait_q <= '0;
    end else begin
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        sent_q[p] <= out_meta_o[p].valid;
      end
      if (empty_o || !quiet) begin
        wait_q <= '0;
      end else if (prompt && wait_q != WAIT_W'(EMPTY_BOUND)) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  EmptiesInTime :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_q < WAIT_W'(EMPTY_BOUND));

`ifndef FORMAL
  // Model queues of header words, keyed by (input, class, destination)
  typedef logic [HDR_W-1:0] word_t;
  word_t model_q[int][$];
  logic order_ok, drained_ok;

  function automatic int key_of(int unsigned input_idx, cls_e cls, logic [PORT_W-1:0] dst);
    return (int'(input_idx) * NUM_CLASSES + int'(cls)) * MAX_PORTS + int'(dst);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_q.delete();
      order_ok   <= 1'b1;
      drained_ok <= 1'b1;
    end else begin
      order_ok   <= 1'b1;
      drained_ok <= 1'b1;

      // Departures first: a header that arrives in this cycle cannot leave
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (out_meta_o[o].valid && out_meta_o[o].head) begin
          bit found;
          found = 1'b0;
          for (int unsigned i = 0; i < NUM_PORTS && !found; i++) begin
            int key;
            key = key_of(i, out_meta_o[o].cls, out_meta_o[o].dst_port);
            if (model_q.exists(key) && model_q[key].size() != 0 &&
                model_q[key][0] == out_data_o[o][HDR_W-1:0]) begin
              void'(model_q[key].pop_front());
              found = 1'b1;
            end
          end
          if (!found) begin
            order_ok <= 1'b0;
          end
        end
      end

      // An empty element holds no header that arrived before this cycle
      if (empty_o) begin
        foreach (model_q[key]) begin
          if (model_q[key].size() != 0) begin
            drained_ok <= 1'b0;
          end
        end
      end

      for (int unsigned i = 0; i < NUM_PORTS; i++) begin
        if (in_meta_i[i].valid && in_meta_i[i].head) begin
          model_q[key_of(i, in_meta_i[i].cls, in_meta_i[i].dst_port)].push_back(
              in_data_i[i][HDR_W-1:0]);
        end
      end
    end
  end

  // Checked a cycle late, from the flags of the departures above
  OldestOfKeyLeaves : assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok);
  EmptyHoldsNone : assert property (@(posedge clk_i) disable iff (!rst_ni) drained_ok);
`endif

  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      unused ^= ^in_tag_i[i];
    end
  end

endmodule
