// Miter of the first fabric stage against its M30 copy, partitioned at the
// route register
//
// The M30 copy differs from the stage only in the reset value of the route
// registers, which the stage reads in one place, the crossbar select of an
// input's valid flit that is not a header. So the miter holds the stage once
// and, beside it, the copy's route registers: reset to all ones and loaded
// by the same flits. If the selects that the copy's registers give equal the
// stage's own in every cycle, the two stages have the same state and outputs
// in every cycle.
//
// The stage starts from reset, held in the first cycle only. The ingress
// sends the body of a message only after its header, so an input's body
// flits are masked until the input's first header since reset. The copy's
// route register of such an input must equal the stage's, which makes the
// select check inductive.

module csw_fab_first_miter
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 1,
    parameter int unsigned FLIT_W = 4,
    parameter int unsigned BUF_DEPTH = EBUF_DEPTH,
    parameter int unsigned REQ_KEEP = 16,
    parameter int unsigned CREDIT_THRESHOLD = 16,
    parameter int unsigned QUEUE_CAP = 12,
    parameter int unsigned OUTPUT_CAP = 20,
    localparam int unsigned NUM_MIDDLE = NUM_PORTS / 8,
    localparam int unsigned NUM_IN = 8
) (
    input logic                                  clk_i,
    input logic          [       NUM_MIDDLE-1:0] fence_i,
    input class_weight_t                         class_weight_i,
    input alloc_req_t                            req_i         [   NUM_IN][NUM_CLASSES][NUM_PORTS],
    input fab_meta_t                             in_meta_i     [   NUM_IN],
    input logic          [           FLIT_W-1:0] in_data_i     [   NUM_IN],
    input buf_crd_t                              buf_crd_i     [NUM_PATHS],
    input logic          [$clog2(NUM_PORTS)-1:0] buf_crd_dest_i[NUM_PATHS]
);

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Body flits come after the first header of their input
  alloc_gnt_t gnt[NUM_IN];
  fab_meta_t meta[NUM_IN];
  logic [NUM_IN-1:0] headed_q;

  always_ff @(posedge clk_i or negedge started_q) begin
    if (!started_q) begin
      headed_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        headed_q[i] <= headed_q[i] || meta[i].valid && meta[i].head;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      meta[i] = in_meta_i[i];
      meta[i].valid = in_meta_i[i].valid && (in_meta_i[i].head || headed_q[i]);
    end
  end

  fab_meta_t out_meta[NUM_PATHS];
  logic [FLIT_W-1:0] out_data[NUM_PATHS];
  logic [NUM_PATHS-1:0] path_idle;

  csw_fab_first_gold #(
      .NUM_PORTS       (NUM_PORTS),
      .NUM_MIDDLE      (NUM_MIDDLE),
      .VCS_PER_CLASS   (VCS_PER_CLASS),
      .FLIT_W          (FLIT_W),
      .BUF_DEPTH       (BUF_DEPTH),
      .REQ_KEEP        (REQ_KEEP),
      .CREDIT_THRESHOLD(CREDIT_THRESHOLD),
      .QUEUE_CAP       (QUEUE_CAP),
      .OUTPUT_CAP      (OUTPUT_CAP)
  ) u_gold (
      .clk_i         (clk_i),
      .rst_ni        (started_q),
      .fence_i       (fence_i),
      .class_weight_i(class_weight_i),
      .req_i         (req_i),
      .gnt_o         (gnt),
      .gnt_voq_o     (),
      .in_meta_i     (meta),
      .in_data_i     (in_data_i),
      .out_meta_o    (out_meta),
      .out_data_o    (out_data),
      .buf_crd_i     (buf_crd_i),
      .buf_crd_dest_i(buf_crd_dest_i),
      .path_idle_o   (path_idle)
  );

  // Route registers of the M30 copy, and the route of each flit
  logic [NUM_IN-1:0][PATH_W-1:0] gate_route_q, gate_route;

  always_comb begin
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      gate_route[i] = gate_route_q[i];
      if (meta[i].head) begin
        gate_route[i] = u_gold.gnt_q[i].valid && u_gold.gnt_q[i].fast ? u_gold.gnt_q[i].path :
            u_gold.last_path_q[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge started_q) begin
    if (!started_q) begin
      gate_route_q <= '1;
    end else begin
      for (int unsigned i = 0; i < NUM_IN; i++) begin
        if (meta[i].valid) begin
          gate_route_q[i] <= gate_route[i];
        end
      end
    end
  end

  // Selects agree, and so do the route registers of inputs past a header
  logic selects_match, routes_match;

  always_comb begin
    selects_match = 1'b1;
    routes_match  = 1'b1;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      routes_match &= !headed_q[i] || gate_route_q[i] == u_gold.route_q[i];
      for (int unsigned o = 0; o < NUM_PATHS; o++) begin
        selects_match &= u_gold.sel[o][i] == (meta[i].valid && gate_route[i] == PATH_W'(o));
      end
    end
    assert (selects_match && routes_match);
  end

  logic unused;
  always_comb begin
    unused = ^path_idle;
    for (int unsigned i = 0; i < NUM_IN; i++) begin
      unused ^= ^gnt[i];
    end
    for (int unsigned o = 0; o < NUM_PATHS; o++) begin
      unused ^= ^{out_meta[o], out_data[o]};
    end
  end

endmodule
