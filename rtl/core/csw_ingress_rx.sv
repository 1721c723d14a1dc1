// Receive side of one ingress: per-VC message state and the decisions on
// each rx flit
//
// A flit in the rx register is checked against its VC's state: an idle VC
// takes it as a header, which is stored, routed and queued, waits for a
// tracker entry, is held for a slice, or is dropped; an open VC chains it to
// its message. The outcome drives the buffer write, the queues, the error
// jobs and the rx error event of the cycle.
`include "csw_assert.svh"

module csw_ingress_rx
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned PORT_ID = 0,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W = $clog2(NUM_VCS),
    localparam int unsigned NUM_VOQS = NUM_CLASSES * NUM_PORTS,
    localparam int unsigned VOQ_W = $clog2(NUM_VOQS)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    link_up_i,
    // flit in the rx register and its checks
    input  logic                                    rx_valid_i,
    input  cls_e                                    rx_cls_i,
    input  logic                                    vc_ok_i,
    input  logic     [     VC_IDX_W-1:0]            rx_vc_i,
    input  logic                                    last_i,
    input  logic                                    crd_ok_i,
    input  hdr_t                                    hdr_i,
    input  logic                                    malformed_i,
    input  logic                                    poisoned_i,
    input  logic                                    hdr_ordered_i,
    input  logic     [         VC_W-1:0]            hdr_vc_i,
    input  logic                                    cop_valid_i,
    input  cop_e                                    cop_kind_i,
    input  logic                                    cop_consume_i,
    input  logic                                    cop_hold_i,
    // routing of the header
    input  logic                                    rx_unroutable_i,
    input  logic                                    ord_wait_i,
    input  logic                                    ord_hit_i,
    input  logic     [       PORT_W-1:0]            rx_port_i,
    input  logic     [  ORDER_IDX_W-1:0]            rx_entry_i,
    input  logic     [   IBUF_PTR_W-1:0]            alloc_slot_i,
    // decisions
    output logic                                    store_o,
    output logic                                    store_head_o,
    output logic                                    store_open_o,
    output logic                                    store_zero_o,
    output logic                                    store_poison_o,
    output logic                                    drop_credit_o,
    output logic                                    clear_open_o,
    output logic                                    link_flit_o,
    output logic                                    app_valid_o,
    output logic     [        VOQ_W-1:0]            app_voq_o,
    output logic     [   IBUF_PTR_W-1:0]            app_slot_o,
    output logic     [        LEN_W-1:0]            app_len_o,
    output logic                                    app_ordered_o,
    output logic     [         VC_W-1:0]            app_vc_o,
    output logic     [  ORDER_IDX_W-1:0]            app_entry_o,
    output logic     [     DOMAIN_W-1:0]            app_domain_o,
    output logic     [       NODE_W-1:0]            app_dst_id_o,
    output logic                                    wait_app_o,
    output logic                                    hold_app_o,
    output logic                                    coh_app_o,
    output cop_e                                    coh_kind_o,
    output logic                                    rx_open_entry_o,
    output logic                                    job_valid_o,
    output logic                                    job_partial_o,
    output logic     [   IBUF_PTR_W-1:0]            job_slot_o,
    output err_e                                    job_type_o,
    output err_evt_t                                rx_err_o,
    // per-VC state seen by the rest of the ingress
    output logic     [        LEN_W-1:0]            partial_len_o,
    output logic     [   IBUF_PTR_W-1:0]            last_slot_o,
    output logic     [      NUM_VCS-1:0][LEN_W-1:0] open_flits_o,
    output logic     [ORDER_ENTRIES-1:0]            order_hold_o,
    output logic                                    idle_o
);

  typedef enum logic [1:0] {
    RX_IDLE = 2'd0,
    RX_OPEN = 2'd1,
    RX_DROP = 2'd2
  } rx_state_e;

  // Receive state per VC

  rx_state_e state_d[NUM_VCS], state_q[NUM_VCS];
  logic [IBUF_PTR_W-1:0] head_slot_q[NUM_VCS];
  logic [IBUF_PTR_W-1:0] last_slot_q[NUM_VCS];
  logic [LEN_W-1:0] count_q[NUM_VCS];
  logic [LEN_W-1:0] len_q[NUM_VCS];
  logic poison_q[NUM_VCS];
  logic [PORT_W-1:0] port_q[NUM_VCS];
  logic ordered_q[NUM_VCS];
  logic [VC_W-1:0] out_vc_q[NUM_VCS];
  logic wait_q[NUM_VCS];
  logic [ORDER_IDX_W-1:0] entry_q[NUM_VCS];
  logic [DOMAIN_W-1:0] domain_q[NUM_VCS];
  logic [NODE_W-1:0] dst_id_q[NUM_VCS];
  logic count_op_q[NUM_VCS];

  // Rx decisions of this cycle
  logic start_msg;
  rx_state_e next_state;

  always_comb begin
    rx_state_e cur_state;
    logic [LEN_W-1:0] flit_num;

    store_o = 1'b0;
    store_head_o = 1'b0;
    store_open_o = 1'b0;
    store_zero_o = 1'b0;
    store_poison_o = 1'b0;
    drop_credit_o = 1'b0;
    clear_open_o = 1'b0;
    start_msg = 1'b0;
    link_flit_o = 1'b0;
    app_valid_o = 1'b0;
    app_voq_o = VOQ_W'(32'(rx_cls_i) * NUM_PORTS + 32'(rx_port_i));
    app_slot_o = alloc_slot_i;
    app_len_o = hdr_i.len;
    app_ordered_o = hdr_ordered_i;
    app_vc_o = hdr_vc_i;
    app_entry_o = rx_entry_i;
    app_domain_o = hdr_i.domain;
    app_dst_id_o = hdr_i.dst_id;
    wait_app_o = 1'b0;
    hold_app_o = 1'b0;
    coh_app_o = 1'b0;
    coh_kind_o = cop_kind_i;
    rx_open_entry_o = 1'b0;
    job_valid_o = 1'b0;
    job_partial_o = 1'b0;
    job_slot_o = alloc_slot_i;
    job_type_o = ERR_UNROUTABLE;
    rx_err_o = '0;
    rx_err_o.port = PORT_W'(PORT_ID);
    rx_err_o.hdr = hdr_i;

    cur_state = state_q[rx_vc_i];
    next_state = cur_state;
    flit_num = count_q[rx_vc_i] + 1'b1;

    if (rx_valid_i) begin
      if (!vc_ok_i || !link_up_i) begin
        // No credit can exist here, so every such flit is logged on its own.
        rx_err_o.valid = 1'b1;
        rx_err_o.etype = ERR_NO_CREDIT;
      end else begin
        unique case (cur_state)
          RX_IDLE: begin
            if (!crd_ok_i) begin
              rx_err_o.valid = 1'b1;
              rx_err_o.etype = ERR_NO_CREDIT;
              next_state = last_i ? RX_IDLE : RX_DROP;
            end else if (malformed_i) begin
              rx_err_o.valid = 1'b1;
              rx_err_o.etype = ERR_MALFORMED;
              drop_credit_o = 1'b1;
              next_state = last_i ? RX_IDLE : RX_DROP;
            end else if (rx_unroutable_i && !cop_consume_i &&
                         (rx_cls_i == CLS_RSP || rx_cls_i == CLS_DAT)) begin
              rx_err_o.valid = 1'b1;
              rx_err_o.etype = ERR_UNROUTABLE;
              drop_credit_o = 1'b1;
              next_state = last_i ? RX_IDLE : RX_DROP;
            end else begin
              store_o = 1'b1;
              store_head_o = 1'b1;
              store_poison_o = poisoned_i;
              if (rx_unroutable_i && !cop_consume_i) begin
                // Request or snoop, so a single flit
                rx_err_o.valid = 1'b1;
                rx_err_o.etype = ERR_UNROUTABLE;
                job_valid_o = 1'b1;
                job_type_o = ERR_UNROUTABLE;
              end else begin
                rx_err_o.valid  = poisoned_i;
                rx_err_o.etype  = ERR_POISON;
                rx_open_entry_o = hdr_ordered_i && !ord_wait_i && !ord_hit_i;
                if (cop_consume_i) begin
                  // Snoops and BI responses of a slice are single flits
                  coh_app_o = 1'b1;
                end else if (last_i) begin
                  app_valid_o = !ord_wait_i && !cop_hold_i;
                  wait_app_o  = ord_wait_i;
                  hold_app_o  = !ord_wait_i && cop_hold_i;
                  coh_app_o   = cop_valid_i && !ord_wait_i;
                end else begin
                  store_open_o = 1'b1;
                  start_msg = 1'b1;
                  next_state = RX_OPEN;
                end
              end
            end
          end

          RX_OPEN: begin
            app_voq_o = VOQ_W'(32'(rx_cls_i) * NUM_PORTS + 32'(port_q[rx_vc_i]));
            app_slot_o = head_slot_q[rx_vc_i];
            app_len_o = len_q[rx_vc_i];
            app_ordered_o = ordered_q[rx_vc_i];
            app_vc_o = out_vc_q[rx_vc_i];
            app_entry_o = entry_q[rx_vc_i];
            app_domain_o = domain_q[rx_vc_i];
            app_dst_id_o = dst_id_q[rx_vc_i];
            job_slot_o = head_slot_q[rx_vc_i];
            if (!crd_ok_i) begin
              job_valid_o = 1'b1;
              job_partial_o = 1'b1;
              job_type_o = ERR_NO_CREDIT;
              clear_open_o = 1'b1;
              next_state = last_i ? RX_IDLE : RX_DROP;
            end else if (last_i != (flit_num == len_q[rx_vc_i] + 1'b1)) begin
              // Tail early or missing
              job_valid_o = 1'b1;
              job_partial_o = 1'b1;
              job_type_o = ERR_MALFORMED;
              drop_credit_o = 1'b1;
              clear_open_o = 1'b1;
              next_state = last_i ? RX_IDLE : RX_DROP;
            end else begin
              store_o = 1'b1;
              store_zero_o = poison_q[rx_vc_i];
              link_flit_o = 1'b1;
              if (last_i) begin
                // A multi-flit snoop answer is held for its Count
                app_valid_o  = !wait_q[rx_vc_i] && !count_op_q[rx_vc_i];
                wait_app_o   = wait_q[rx_vc_i];
                hold_app_o   = count_op_q[rx_vc_i];
                coh_app_o    = count_op_q[rx_vc_i];
                coh_kind_o   = COP_COUNT;
                clear_open_o = 1'b1;
                next_state = RX_IDLE;
              end else begin
                store_open_o = 1'b1;
              end
            end
          end

          default: begin
            drop_credit_o = crd_ok_i;
            next_state = last_i ? RX_IDLE : RX_DROP;
          end
        endcase
      end
    end
  end

  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      state_d[v] = state_q[v];
      if (!link_up_i) begin
        state_d[v] = RX_IDLE;
      end else if (rx_valid_i && vc_ok_i && rx_vc_i == VC_IDX_W'(v)) begin
        state_d[v] = next_state;
      end
    end
  end

  for (genvar v = 0; v < NUM_VCS; v++) begin : g_rx_vc
    logic this_vc;
    assign this_vc = rx_valid_i && vc_ok_i && link_up_i && rx_vc_i == VC_IDX_W'(v);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[v] <= RX_IDLE;
        head_slot_q[v] <= '0;
        last_slot_q[v] <= '0;
        count_q[v] <= '0;
        len_q[v] <= '0;
        poison_q[v] <= 1'b0;
        port_q[v] <= '0;
        ordered_q[v] <= 1'b0;
        out_vc_q[v] <= '0;
        wait_q[v] <= 1'b0;
        count_op_q[v] <= 1'b0;
        entry_q[v] <= '0;
        domain_q[v] <= '0;
        dst_id_q[v] <= '0;
      end else begin
        state_q[v] <= state_d[v];
        if (this_vc && start_msg) begin
          head_slot_q[v] <= alloc_slot_i;
          last_slot_q[v] <= alloc_slot_i;
          count_q[v] <= LEN_W'(1);
          len_q[v] <= hdr_i.len;
          poison_q[v] <= poisoned_i;
          port_q[v] <= rx_port_i;
          ordered_q[v] <= hdr_ordered_i;
          out_vc_q[v] <= hdr_vc_i;
          wait_q[v] <= ord_wait_i;
          count_op_q[v] <= cop_valid_i && cop_kind_i == COP_COUNT;
          entry_q[v] <= rx_entry_i;
          domain_q[v] <= hdr_i.domain;
          dst_id_q[v] <= hdr_i.dst_id;
        end else if (this_vc && link_flit_o) begin
          last_slot_q[v] <= alloc_slot_i;
          count_q[v] <= count_q[v] + 1'b1;
        end
      end
    end
  end

  // Per-VC state seen by the rest of the ingress
  assign partial_len_o = count_q[rx_vc_i] - 1'b1;
  assign last_slot_o   = last_slot_q[rx_vc_i];

  always_comb begin
    idle_o = 1'b1;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      open_flits_o[v] = (state_q[v] == RX_OPEN) ? count_q[v] : '0;
      if (state_q[v] == RX_OPEN) begin
        idle_o = 1'b0;
      end
    end
  end

  // Entries held by messages still being received
  always_comb begin
    order_hold_o = '0;
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      if (state_q[v] == RX_OPEN && ordered_q[v] && !wait_q[v]) begin
        order_hold_o[entry_q[v]] = 1'b1;
      end
    end
  end

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, NUM_PORTS >= 2 && NUM_PORTS <= MAX_PORTS && PORT_ID < NUM_PORTS)
  `CSW_ASSERT(StoreOnlyWithCredit, store_o |-> crd_ok_i)
  `CSW_ASSERT(WaitOrAppend, !(wait_app_o && app_valid_o) && !(hold_app_o && app_valid_o))

endmodule
