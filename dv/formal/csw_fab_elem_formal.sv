// Proof wrapper of csw_fab_elem as a middle element of the 16-port fabric
//
// Inputs 0 and 4 carry traffic, and the other six are not built, because
// they would only stay idle. The two share a plane, so they compete for the
// same two outputs. Each active input sends whole messages, header first,
// with the length its header gives (payload only on data), each flit on a
// credit of the element's input buffer. Destinations are ports 0, 1, 8 and
// 9, two behind each of the two outputs, which the element picks from the
// port and the input's plane as the middle stage does. Downstream buffers
// take every flit and return its credit whenever the inputs say, so a credit
// may be held back without bound. Reset comes in the first cycle and
// whenever the inputs ask for it.
//
// We follow one key (an active input, a class and a destination port) that
// the inputs pick and hold. Its messages carry a sequence number in the
// header's transaction field and in every payload flit, with the flit's
// place in the message. At the outputs they must leave in sequence, whole,
// in flit order and on one output link without a break, and when the
// element shows empty every one of them must have left.
module csw_fab_elem_formal
  import csw_pkg::*;
#(
    parameter  int unsigned BUF_DEPTH = 6,
    parameter  int unsigned OUT_DEPTH = 12,
    // Empty time of the two active inputs' buffers and the fabric
    // description's 16 cycles
    parameter  int unsigned EMPTY_BOUND = 2 * BUF_DEPTH + 16,
    localparam int unsigned FLIT_W    = HDR_W,
    localparam int unsigned NUM_PORTS = 8,
    localparam int unsigned NUM_ACT   = 2,
    localparam int unsigned ACT_STEP  = 4,
    localparam int unsigned NUM_PLANES = 4,
    localparam int unsigned TAG_W     = 3,
    localparam int unsigned NUM_DEST  = 16,
    localparam int unsigned DEST_W    = $clog2(NUM_DEST),
    localparam int unsigned CRD_W     = $clog2(BUF_DEPTH + 1),
    localparam int unsigned HOLD_W    = $clog2(OUT_DEPTH + 1),
    localparam int unsigned SEQ_W     = 4
) (
    input logic                    clk_i,
    input logic                    reset_i,
    input logic       [       7:0] age_limit_i,
    input logic                    tick_i,
    input class_weight_t           class_weight_i,
    // Active inputs
    input logic       [NUM_ACT-1:0] send_i,
    input cls_e                    cls_i    [NUM_ACT],
    input logic       [LEN_W-1:0]  len_i    [NUM_ACT],
    input logic                    ordered_i[NUM_ACT],
    input logic       [1:0]        dst_i    [NUM_ACT],
    input logic       [FLIT_W-1:0] data_i   [NUM_ACT],
    // Downstream credit returns, one class per output
    input logic       [NUM_PORTS-1:0] ret_i,
    input cls_e                    ret_cls_i[NUM_PORTS],
    // Followed key
    input logic                    key_in_i,
    input cls_e                    key_cls_i,
    input logic       [1:0]        key_dst_i
);

  // Destination ports 0, 1, 8 and 9, two behind each of the two outputs
  function automatic logic [3:0] port_of(logic [1:0] pick);
    return {pick[1], 2'b00, pick[0]};
  endfunction

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // The followed key is fixed from the first cycle
  logic key_in_q;
  cls_e key_cls_q;
  logic [3:0] key_dst_q;
  logic key_in;
  cls_e key_cls;
  logic [3:0] key_dst;

  always_ff @(posedge clk_i) begin
    key_in_q  <= key_in;
    key_cls_q <= key_cls;
    key_dst_q <= key_dst;
  end

  assign key_in  = started_q ? key_in_q : key_in_i;
  assign key_cls = started_q ? key_cls_q : key_cls_i;
  assign key_dst = started_q ? key_dst_q : port_of(key_dst_i);

  // Element ports
  fab_meta_t in_meta[NUM_PORTS];
  logic [FLIT_W-1:0] in_data[NUM_PORTS];
  logic [TAG_W-1:0] in_tag[NUM_PORTS];
  buf_crd_t crd[NUM_PORTS];
  logic [DEST_W-1:0] crd_dest[NUM_PORTS];
  fab_meta_t out_meta[NUM_PORTS];
  logic [FLIT_W-1:0] out_data[NUM_PORTS];
  buf_crd_t buf_crd[NUM_PORTS];
  logic [TAG_W-1:0] buf_crd_dest[NUM_PORTS];
  logic empty;

  // Upstream links of the active inputs: credits, the open message and the
  // flits left of it, and the key's sequence numbers
  logic [CRD_W-1:0] credits_q[NUM_ACT];
  logic [NUM_ACT-1:0] open_q;
  logic [LEN_W-1:0] left_q[NUM_ACT], place_q[NUM_ACT];
  cls_e open_cls_q[NUM_ACT];
  logic [3:0] open_dst_q[NUM_ACT];
  logic [NUM_ACT-1:0] open_key_q;
  logic [SEQ_W-1:0] sent_q, sent_seq_q;
  logic [NUM_ACT-1:0] sending, is_key;

  always_comb begin
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      in_meta[i] = '0;
      in_data[i] = '0;
      in_tag[i]  = '0;
    end
    for (int unsigned a = 0; a < NUM_ACT; a++) begin
      hdr_t hdr;
      logic [3:0] dst;
      cls_e cls;

      sending[a] = send_i[a] && credits_q[a] != '0;
      cls = open_q[a] ? open_cls_q[a] : cls_i[a];
      dst = open_q[a] ? open_dst_q[a] : port_of(dst_i[a]);
      is_key[a] = key_in == 1'(a) && cls == key_cls && dst == key_dst;

      hdr = hdr_t'(data_i[a]);
      hdr.len = (cls_i[a] != CLS_DAT) ? '0 :
          (32'(len_i[a]) > MAX_PAYLOAD_FLITS) ? LEN_W'(MAX_PAYLOAD_FLITS) : len_i[a];
      hdr.ordered = ordered_i[a];
      if (is_key[a]) begin
        hdr.txn_id = TXN_W'(sent_q);
      end

      in_meta[a*ACT_STEP].valid = sending[a];
      in_meta[a*ACT_STEP].src_port = PORT_W'(a);
      in_meta[a*ACT_STEP].dst_port = PORT_W'(dst);
      in_meta[a*ACT_STEP].cls = cls;
      in_meta[a*ACT_STEP].vc = '0;
      in_meta[a*ACT_STEP].head = !open_q[a];
      in_meta[a*ACT_STEP].last = open_q[a] ? left_q[a] == LEN_W'(1) : hdr.len == '0;
      if (!open_q[a]) begin
        in_data[a*ACT_STEP] = FLIT_W'(hdr);
      end else if (open_key_q[a]) begin
        in_data[a*ACT_STEP] = FLIT_W'({sent_seq_q, place_q[a]});
      end else begin
        in_data[a*ACT_STEP] = data_i[a];
      end
      // Middle stage tag: output element, then the plane of the input
      in_tag[a*ACT_STEP] = TAG_W'({dst[3], 2'((a * ACT_STEP) % NUM_PLANES)});
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned a = 0; a < NUM_ACT; a++) begin
        credits_q[a] <= CRD_W'(BUF_DEPTH);
        left_q[a] <= '0;
        place_q[a] <= '0;
        open_cls_q[a] <= CLS_REQ;
        open_dst_q[a] <= '0;
      end
      open_q <= '0;
      open_key_q <= '0;
      sent_q <= '0;
      sent_seq_q <= '0;
    end else begin
      for (int unsigned a = 0; a < NUM_ACT; a++) begin
        credits_q[a] <= credits_q[a] - CRD_W'(sending[a]) + CRD_W'(crd[a*ACT_STEP].valid);
        if (sending[a]) begin
          open_q[a] <= !in_meta[a*ACT_STEP].last;
          if (!open_q[a]) begin
            left_q[a] <= hdr_t'(in_data[a*ACT_STEP]).len;
            place_q[a] <= LEN_W'(1);
            open_cls_q[a] <= cls_i[a];
            open_dst_q[a] <= port_of(dst_i[a]);
            open_key_q[a] <= is_key[a];
            if (is_key[a]) begin
              sent_q <= sent_q + 1'b1;
              sent_seq_q <= sent_q;
            end
          end else begin
            left_q[a] <= left_q[a] - 1'b1;
            place_q[a] <= place_q[a] + 1'b1;
          end
        end
      end
    end
  end

  // Downstream buffers: flits held per output and class, and one credit
  // back when the inputs say
  logic [HOLD_W-1:0] held_q[NUM_PORTS][NUM_CLASSES];

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      buf_crd[o] = '0;
      buf_crd[o].valid = ret_i[o] && held_q[o][ret_cls_i[o]] != '0;
      buf_crd[o].cls = ret_cls_i[o];
      buf_crd_dest[o] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          held_q[o][c] <= '0;
        end
      end
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
          held_q[o][c] <= held_q[o][c] +
              HOLD_W'(out_meta[o].valid && out_meta[o].cls == cls_e'(c)) -
              HOLD_W'(buf_crd[o].valid && buf_crd[o].cls == cls_e'(c));
        end
      end
    end
  end

  csw_fab_elem #(
      .VCS_PER_CLASS (1),
      .FLIT_W        (FLIT_W),
      .BUF_DEPTH     (BUF_DEPTH),
      .OUT_DEPTH     (OUT_DEPTH),
      .OUT_REQ_KEEP  (2),
      .OUT_QUEUE_CAP (0),
      .OUT_OUTPUT_CAP(OUT_DEPTH),
      .NUM_DEST      (NUM_DEST),
      .INPUTS_BUILT  (8'h11)
  ) u_elem (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .age_limit_i  (age_limit_i),
      .tick_i       (tick_i),
      .class_weight_i(class_weight_i),
      .in_meta_i    (in_meta),
      .in_data_i    (in_data),
      .in_tag_i     (in_tag),
      .crd_o        (crd),
      .crd_dest_o    (crd_dest),
      .out_meta_o   (out_meta),
      .out_data_o   (out_data),
      .buf_crd_i    (buf_crd),
      .buf_crd_dest_i(buf_crd_dest),
      .empty_o      (empty)
  );

  csw_fab_elem_props #(
      .FLIT_W     (FLIT_W),
      .BUF_DEPTH  (BUF_DEPTH),
      .EMPTY_BOUND(EMPTY_BOUND)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .in_meta_i (in_meta),
      .in_data_i (in_data),
      .in_tag_i  (in_tag),
      .out_meta_o(out_meta),
      .out_data_o(out_data),
      .buf_crd_i (buf_crd),
      .empty_o   (empty)
  );

  // The key's messages at the outputs: the next in sequence, whole and in
  // flit order, on one link without a break
  logic [SEQ_W-1:0] left_seq_q, cur_seq_q;
  logic [NUM_PORTS-1:0] cur_open_q;
  logic [LEN_W-1:0] cur_place_q[NUM_PORTS];
  logic [NUM_PORTS-1:0] out_key, out_ok;

  always_comb begin
    for (int unsigned o = 0; o < NUM_PORTS; o++) begin
      hdr_t hdr;
      hdr = hdr_t'(out_data[o]);
      out_key[o] = out_meta[o].valid && out_meta[o].head && out_meta[o].src_port == PORT_W'(key_in) &&
          out_meta[o].cls == key_cls && out_meta[o].dst_port == PORT_W'(key_dst);
      out_ok[o] = 1'b1;
      if (out_key[o]) begin
        out_ok[o] = SEQ_W'(hdr.txn_id) == left_seq_q && cur_open_q == '0;
      end
      if (cur_open_q[o]) begin
        out_ok[o] = out_meta[o].valid && !out_meta[o].head &&
            out_data[o][SEQ_W+LEN_W-1:0] == {cur_seq_q, cur_place_q[o]};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      left_seq_q <= '0;
      cur_seq_q <= '0;
      cur_open_q <= '0;
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        cur_place_q[o] <= '0;
      end
    end else begin
      for (int unsigned o = 0; o < NUM_PORTS; o++) begin
        if (out_key[o]) begin
          left_seq_q <= left_seq_q + 1'b1;
          cur_seq_q <= left_seq_q;
          cur_open_q[o] <= !out_meta[o].last;
          cur_place_q[o] <= LEN_W'(1);
        end else if (cur_open_q[o] && out_meta[o].valid) begin
          cur_open_q[o] <= !out_meta[o].last;
          cur_place_q[o] <= cur_place_q[o] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      KeyInSequence : assert (&out_ok);
      KeyNoneLeft : assert (!empty || left_seq_q == sent_q);
    end
  end

  logic unused;
  always_comb begin
    unused = 1'b0;
    for (int unsigned i = 0; i < NUM_PORTS; i++) begin
      unused ^= ^{crd[i], crd_dest[i]};
    end
  end

endmodule
