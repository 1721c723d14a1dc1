// Proof wrapper of the first fabric stage for the fence checks
//
// Every input of the stage is free except the read streams, which follow the
// ingress's contract: an input's header arrives in the cycle its grant
// arrives if that grant is fast, or in the cycle after. Body flits and the
// credit returns are free. Reset comes in the first cycle and whenever the
// inputs ask for it.
module csw_fab_first_formal
  import csw_pkg::*;
#(
    parameter  int unsigned NUM_PORTS        = 16,
    parameter  int unsigned VCS_PER_CLASS    = 1,
    parameter  int unsigned FLIT_W           = 1,
    parameter  int unsigned BUF_DEPTH        = 16,
    parameter  int unsigned REQ_KEEP         = 4,
    parameter  int unsigned CREDIT_THRESHOLD = 4,
    parameter  int unsigned QUEUE_CAP        = 5,
    parameter  int unsigned OUTPUT_CAP       = 8,
    localparam int unsigned NUM_MIDDLE       = NUM_PORTS / 8,
    localparam int unsigned NUM_IN           = 8,
    localparam int unsigned EGR_W            = $clog2(NUM_PORTS)
) (
    input logic                           clk_i,
    input logic                           reset_i,
    input logic          [NUM_MIDDLE-1:0] fence_i,
    input class_weight_t                  class_weight_i,
    input alloc_req_t                     req_i         [   NUM_IN][NUM_CLASSES][NUM_PORTS],
    input fab_meta_t                      in_meta_i     [   NUM_IN],
    input logic          [    FLIT_W-1:0] in_data_i     [   NUM_IN],
    input buf_crd_t                       buf_crd_i     [NUM_PATHS],
    input logic          [     EGR_W-1:0] buf_crd_dest_i[NUM_PATHS]
);

  logic started_q = 1'b0;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  assign rst_n = started_q && !reset_i;

  alloc_gnt_t gnt[NUM_IN];
  fab_meta_t out_meta[NUM_PATHS];
  logic [FLIT_W-1:0] out_data[NUM_PATHS];
  logic [NUM_PATHS-1:0] path_idle;

  csw_fab_first #(
      .NUM_PORTS       (NUM_PORTS),
      .NUM_MIDDLE      (NUM_MIDDLE),
      .VCS_PER_CLASS   (VCS_PER_CLASS),
      .FLIT_W          (FLIT_W),
      .BUF_DEPTH       (BUF_DEPTH),
      .REQ_KEEP        (REQ_KEEP),
      .CREDIT_THRESHOLD(CREDIT_THRESHOLD),
      .QUEUE_CAP       (QUEUE_CAP),
      .OUTPUT_CAP      (OUTPUT_CAP)
  ) u_first (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .fence_i       (fence_i),
      .class_weight_i(class_weight_i),
      .req_i         (req_i),
      .gnt_o         (gnt),
      .gnt_voq_o     (),
      .in_meta_i     (in_meta_i),
      .in_data_i     (in_data_i),
      .out_meta_o    (out_meta),
      .out_data_o    (out_data),
      .buf_crd_i     (buf_crd_i),
      .buf_crd_dest_i(buf_crd_dest_i),
      .path_idle_o   (path_idle)
  );

  csw_fab_first_props #(
      .NUM_MIDDLE(NUM_MIDDLE)
  ) u_props (
      .clk_i     (clk_i),
      .rst_ni    (rst_n),
      .fence_i   (fence_i),
      .gnt_o     (gnt),
      .out_meta_o(out_meta)
  );

  // Headers follow their input's grant
  logic [NUM_IN-1:0] granted_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      granted_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        granted_q[i] <= gnt[i].valid;
      end
    end
  end

  logic stream_ok;

  always_comb begin
    stream_ok = 1'b1;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      if (in_meta_i[i].valid && in_meta_i[i].head && !granted_q[i] && !(gnt[i].valid && gnt[i].fast)) begin
        stream_ok = 1'b0;
      end
    end
    if (rst_n) begin
      StreamFollowsGrant : assume (stream_ok);
    end
  end

  logic unused;
  always_comb begin
    unused = ^path_idle;
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      unused ^= ^out_data[o];
    end
  end

endmodule
