// Proof wrapper of csw_fab_in
//
// The upstream link sends whole messages, header first, with the length its
// header gives (payload only on data, at most MAX_PAYLOAD_FLITS flits), and
// a flit only on a credit. The allocator grants only a queue that requests,
// and only once the previous message's last flit is read. Reset comes in the
// first cycle and whenever the inputs ask for it.
module csw_fab_in_formal
  import csw_pkg::*;
#(
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned FLIT_W  = HDR_W,
    parameter  int unsigned NUM_OUT = 8,
    localparam int unsigned OUT_W   = $clog2(NUM_OUT),
    localparam int unsigned CRD_W   = $clog2(DEPTH + 1)
) (
    input logic                    clk_i,
    input logic                    reset_i,
    input logic                    watch_i,
    input logic       [       7:0] age_limit_i,
    input logic                    tick_i,
    input fab_meta_t               meta_i,
    input logic       [FLIT_W-1:0] data_i,
    input logic       [ OUT_W-1:0] tag_i,
    input alloc_gnt_t              gnt_i,
    input logic                    cross_free_i
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  // Upstream link: credits, the open message and the flits left of it
  logic [CRD_W-1:0] credits_q;
  logic open_q;
  logic [LEN_W-1:0] left_q;
  cls_e cls_q;
  buf_crd_t crd;
  fab_meta_t in_meta;
  logic [FLIT_W-1:0] in_data;
  hdr_t hdr;

  always_comb begin
    hdr = hdr_t'(data_i);
    in_meta = meta_i;
    in_meta.valid = meta_i.valid && credits_q != '0;
    in_meta.head = !open_q;
    if (!open_q) begin
      if (meta_i.cls != CLS_DAT) begin
        hdr.len = '0;
      end else if (32'(hdr.len) > MAX_PAYLOAD_FLITS) begin
        hdr.len = LEN_W'(MAX_PAYLOAD_FLITS);
      end
      in_meta.last = hdr.len == '0;
    end else begin
      in_meta.cls  = cls_q;
      in_meta.last = left_q == LEN_W'(1);
    end
    in_data = open_q ? data_i : FLIT_W'(hdr);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= CRD_W'(DEPTH);
      open_q <= 1'b0;
      left_q <= '0;
      cls_q <= CLS_REQ;
    end else begin
      credits_q <= credits_q - CRD_W'(in_meta.valid) + CRD_W'(crd.valid);
      if (in_meta.valid) begin
        open_q <= !in_meta.last;
        if (!open_q) begin
          left_q <= hdr.len;
          cls_q  <= meta_i.cls;
        end else begin
          left_q <= left_q - 1'b1;
        end
      end
    end
  end

  // Allocator, and the element's crossing decision: a grant of the message
  // completing now crosses when the input offers it and cross_free_i holds
  alloc_req_t req[NUM_CLASSES][NUM_OUT];
  logic [NUM_CLASSES*NUM_OUT-1:0] waiting, arrival_hit;
  alloc_req_t arrival;
  logic arrival_cross, slot_busy, crossing;
  logic [NUM_CLASSES*NUM_OUT-1:0] gnt_hit, gnt_take;
  logic [OUT_W-1:0] crd_out;
  alloc_gnt_t gnt;
  fab_meta_t rd_meta;
  logic [FLIT_W-1:0] rd_data;
  logic [OUT_W-1:0] rd_out;
  logic empty;

  always_comb begin
    gnt = gnt_i;
    gnt.port = PORT_W'(gnt_i.port[OUT_W-1:0]);
    gnt.valid = gnt_i.valid && (req[gnt_i.cls][gnt_i.port[OUT_W-1:0]].valid ||
        arrival_hit[{gnt_i.cls, gnt_i.port[OUT_W-1:0]}]) && !(slot_busy && !rd_meta.last);
    gnt_hit = '0;
    gnt_hit[{gnt.cls, OUT_W'(gnt.port)}] = 1'b1;
    gnt_take = gnt.valid ? gnt_hit : '0;
    crossing = gnt.valid && arrival_cross && arrival_hit[{gnt.cls, OUT_W'(gnt.port)}] &&
        !waiting[{gnt.cls, OUT_W'(gnt.port)}];
  end

  csw_fab_in #(
      .FLIT_W (FLIT_W),
      .DEPTH  (DEPTH),
      .NUM_OUT(NUM_OUT)
  ) u_in (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .age_limit_i    (age_limit_i),
      .tick_i         (tick_i),
      .in_meta_i      (in_meta),
      .in_data_i      (in_data),
      .in_tag_i       (tag_i),
      .crd_o          (crd),
      .crd_out_o      (crd_out),
      .req_o          (req),
      .waiting_o      (waiting),
      .arrival_o      (arrival),
      .arrival_hit_o  (arrival_hit),
      .gnt_i          (gnt),
      .gnt_hit_i      (gnt_hit),
      .gnt_take_i     (gnt_take),
      .cross_free_i   (cross_free_i),
      .arrival_cross_o(arrival_cross),
      .cross_i        (crossing),
      .rd_meta_o      (rd_meta),
      .rd_data_o      (rd_data),
      .rd_out_o       (rd_out),
      .slot_busy_o    (slot_busy),
      .empty_o        (empty)
  );

  csw_fab_in_props #(
      .FLIT_W (FLIT_W),
      .DEPTH  (DEPTH),
      .NUM_OUT(NUM_OUT)
  ) u_props (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .watch_i  (watch_i),
      .in_meta_i(in_meta),
      .in_data_i(in_data),
      .in_tag_i (tag_i),
      .req_o    (req),
      .arrival_o(arrival),
      .gnt_i    (gnt),
      .cross_i  (crossing),
      .rd_meta_o(rd_meta),
      .rd_data_o(rd_data),
      .rd_out_o (rd_out)
  );

  logic unused;
  assign unused = ^{empty, crd_out};

endmodule
