// Miter of the error queue against the M11 copy of the ingress, partitioned
// at the header copy
//
// The M11 copy differs from the ingress only in the write enable of the error
// queue's header copy, which it also asserts at body-flit stores. The queue
// reads the copy in one place, the header read of a job it issues. So the
// miter holds the queue once and, beside it, one flag per buffer slot that
// says whether the copy's header RAM holds what the queue's own does at that
// slot: set by a store that both write, cleared by a store that only the copy
// writes. Unwritten slots start unequal. If every header read of the queue
// finds its slot equal, the copy reads the same headers, and the two
// ingresses have the same state and outputs in every cycle.
//
// The queue starts from reset, held in the first cycle only. Its inputs from
// the rest of the ingress are free, under four rules of the ingress that
// csw_ingress_err_props checks in every top-level simulation, under the same
// names:
//   HeadStored      a header is stored only with a flit store
//   JobsHoldHeads   a job names a slot whose last stored flit is a header
//   StoreNotListed  no flit is stored into a slot that a list holds
//   NextListed      a list's next head is a slot of that list other than the
//                   head
// The header RAM's read data stays free, which covers every header the queue
// can read.

module csw_ingress_err_miter
  import csw_pkg::*;
#(
    parameter  int unsigned FLIT_W    = 512,
    localparam int unsigned NUM_LISTS = 2,
    localparam int unsigned RX_LIST   = 0,
    localparam int unsigned TMO_LIST  = 1
) (
    input logic                  clk_i,
    input logic                  store_i,
    input logic                  store_head_i,
    input logic [IBUF_PTR_W-1:0] store_slot_i,
    input hdr_t                  hdr_wdata_i,
    input logic                  rx_job_valid_i,
    input logic [IBUF_PTR_W-1:0] rx_job_slot_i,
    input err_e                  rx_job_type_i,
    input logic                  rx_job_log_i,
    input logic                  tmo_job_valid_i,
    input logic [IBUF_PTR_W-1:0] tmo_job_slot_i,
    input logic [IBUF_PTR_W-1:0] msg_next_i     [IBUF_DEPTH],
    input logic [IBUF_PTR_W-1:0] flit_next_i    [IBUF_DEPTH],
    input logic [     LEN_W-1:0] msg_len_i      [IBUF_DEPTH],
    input err_evt_t              rx_err_i,
    input logic                  turn_ready_i
);

  // Reset in the first cycle. It is a register rather than an assumption,
  // so the queue and the flags start from one state by construction.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  // Write enables of the ingress and of the M11 copy, as the row gives them
  logic gold_we, gate_we;

  assign gold_we = store_i && store_head_i;
  assign gate_we = store_i || store_head_i;

  logic [            1:0] next_we;
  logic [IBUF_PTR_W-1:0] next_idx[2];
  logic [IBUF_PTR_W-1:0] next_val[2];
  logic                   free_valid;
  logic [IBUF_PTR_W-1:0] free_slot;
  err_evt_t               err;
  gen_msg_t               turn_msg;
  logic                   busy;

  csw_ingress_err #(
      .FLIT_W (FLIT_W),
      .PORT_ID(0)
  ) u_err (
      .clk_i          (clk_i),
      .rst_ni         (started_q),
      .hdr_we_i       (gold_we),
      .hdr_waddr_i    (store_slot_i),
      .hdr_wdata_i    (hdr_wdata_i),
      .rx_job_valid_i (rx_job_valid_i),
      .rx_job_slot_i  (rx_job_slot_i),
      .rx_job_type_i  (rx_job_type_i),
      .rx_job_log_i   (rx_job_log_i),
      .tmo_job_valid_i(tmo_job_valid_i),
      .tmo_job_slot_i (tmo_job_slot_i),
      .msg_next_i     (msg_next_i),
      .flit_next_i    (flit_next_i),
      .msg_len_i      (msg_len_i),
      .next_we_o      (next_we),
      .next_idx_o     (next_idx),
      .next_val_o     (next_val),
      .free_valid_o   (free_valid),
      .free_slot_o    (free_slot),
      .rx_err_i       (rx_err_i),
      .err_o          (err),
      .turn_msg_o     (turn_msg),
      .turn_ready_i   (turn_ready_i),
      .busy_o         (busy)
  );

  // Slots where the two header RAMs agree
  logic [IBUF_DEPTH-1:0] same_d, same_q;

  always_comb begin
    same_d = same_q;
    if (gate_we) begin
      same_d[store_slot_i] = gold_we;
    end
  end

  // Slots that each list holds
  logic [NUM_LISTS-1:0][IBUF_DEPTH-1:0] listed_d, listed_q;

  always_comb begin
    listed_d = listed_q;
    for (int unsigned l = 0; l < NUM_LISTS; l++) begin
      if (u_err.list_pop[l]) begin
        listed_d[l][u_err.list_head_q[l]] = 1'b0;
      end
    end
    if (rx_job_valid_i) begin
      listed_d[RX_LIST][rx_job_slot_i] = 1'b1;
    end
    if (tmo_job_valid_i) begin
      listed_d[TMO_LIST][tmo_job_slot_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge started_q) begin
    if (!started_q) begin
      same_q   <= '0;
      listed_q <= '0;
    end else begin
      same_q   <= same_d;
      listed_q <= listed_d;
    end
  end

  // Rules of the ingress
  logic next_listed;

  always_comb begin
    next_listed = 1'b1;
    for (int unsigned l = 0; l < NUM_LISTS; l++) begin
      if (u_err.list_pop[l] && u_err.list_head_q[l] != u_err.list_tail_q[l]) begin
        next_listed &= listed_q[l][msg_next_i[u_err.list_head_q[l]]] &&
            msg_next_i[u_err.list_head_q[l]] != u_err.list_head_q[l];
      end
    end
  end

  always_comb begin
    if (started_q) begin
      assume (!store_head_i || store_i);
      assume (!rx_job_valid_i || same_d[rx_job_slot_i]);
      assume (!tmo_job_valid_i || same_d[tmo_job_slot_i]);
      assume (!store_i || (!listed_q[RX_LIST][store_slot_i] && !listed_q[TMO_LIST][store_slot_i]));
      assume (next_listed);
    end
  end

  // Header reads find their slot equal. Listed slots are equal and a valid
  // list's head is listed, which makes the check inductive.
  logic lists_ok;

  always_comb begin
    lists_ok = 1'b1;
    for (int unsigned l = 0; l < NUM_LISTS; l++) begin
      lists_ok &= (listed_q[l] & ~same_q) == '0;
      lists_ok &= !u_err.list_valid_q[l] || listed_q[l][u_err.list_head_q[l]];
    end
    assert (lists_ok && (!u_err.hdr_re || same_q[u_err.hdr_raddr]));
  end

  logic unused;
  assign unused = ^{next_we, next_idx[0], next_idx[1], next_val[0], next_val[1], free_valid,
                    free_slot, err, turn_msg, busy};

endmodule
