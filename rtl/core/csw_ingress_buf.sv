// Shared flit buffer of one ingress
//
// Flits are written to a 64-slot RAM at a slot picked a cycle ahead from the
// free mask, and chained into their message through a next pointer per slot.
// A grant streams the message out one flit per cycle onto the fabric. Every
// slot that leaves (read to the fabric, freed by the error queue or the slice
// operations, or cut by a link going down) is counted per rx VC for the
// credit return.
//
// With GNT_REG the grant comes from a register. While the read port is idle
// it reads the first flit of the head that the queues name (pf_*), and the
// RAM's read register keeps it, so a fast grant of that head sends it in the
// cycle the grant arrives. Any other grant reads its first flit then, and the
// message leaves from the next cycle.
`include "csw_assert.svh"

module csw_ingress_buf
  import csw_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 16,
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter int unsigned FLIT_W = 512,
    parameter int unsigned PORT_ID = 0,
    parameter bit GNT_REG = 1'b1,
    localparam int unsigned NUM_VCS = NUM_CLASSES * VCS_PER_CLASS,
    localparam int unsigned VC_IDX_W = $clog2(NUM_VCS),
    localparam int unsigned INC_W = 4,
    localparam int unsigned VOQ_W = $clog2(NUM_CLASSES * NUM_PORTS)
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    link_up_i,
    // rx flit and what the receive side decided on it
    input  logic       [     FLIT_W-1:0]            rx_data_i,
    input  logic       [   VC_IDX_W-1:0]            rx_vc_i,
    input  logic                                    store_i,
    input  logic                                    store_head_i,
    input  logic                                    store_open_i,
    input  logic                                    store_zero_i,
    input  logic                                    store_poison_i,
    input  logic                                    clear_open_i,
    input  logic                                    link_flit_i,
    input  logic       [ IBUF_PTR_W-1:0]            last_slot_i,
    input  logic                                    drop_credit_i,
    input  logic       [    NUM_VCS-1:0][LEN_W-1:0] open_flits_i,
    output logic       [ IBUF_PTR_W-1:0]            alloc_slot_o,
    // slots freed elsewhere
    input  logic                                    err_free_valid_i,
    input  logic       [ IBUF_PTR_W-1:0]            err_free_slot_i,
    input  logic                                    coh_free_valid_i,
    input  logic       [ IBUF_PTR_W-1:0]            coh_free_slot_i,
    input  logic                                    coh_drop_valid_i,
    input  logic       [ IBUF_PTR_W-1:0]            coh_drop_slot_i,
    output logic       [    NUM_VCS-1:0][INC_W-1:0] free_inc_o,
    output logic       [ IBUF_PTR_W-1:0]            flit_next_o     [IBUF_DEPTH],
    // fabric read
    input  alloc_gnt_t                              alloc_gnt_i,
    input  logic       [ IBUF_PTR_W-1:0]            gnt_slot_i,
    input  logic       [      LEN_W-1:0]            gnt_len_i,
    input  logic                                    pf_valid_i,
    input  logic       [ IBUF_PTR_W-1:0]            pf_slot_i,
    input  logic       [      LEN_W-1:0]            pf_len_i,
    input  logic                                    gnt_pf_i,
    output fab_meta_t                               fab_meta_o,
    output logic       [     FLIT_W-1:0]            fab_data_o,
    // message facts, written with the header and when a message is routed,
    // held or cut short
    input  logic                                    hdr_ordered_i,
    input  logic       [       VC_W-1:0]            hdr_vc_i,
    input  logic       [ORDER_IDX_W-1:0]            hdr_entry_i,
    input  logic                                    hdr_lookup_i,
    input  logic                                    rel_route_i,
    input  logic       [ IBUF_PTR_W-1:0]            rel_slot_i,
    input  logic       [ORDER_IDX_W-1:0]            rel_entry_i,
    input  logic       [      VOQ_W-1:0]            rel_voq_i,
    input  logic                                    hold_app_i,
    input  logic       [ IBUF_PTR_W-1:0]            app_slot_i,
    input  logic       [      VOQ_W-1:0]            app_voq_i,
    input  logic                                    job_partial_i,
    input  logic       [ IBUF_PTR_W-1:0]            job_slot_i,
    input  logic       [      LEN_W-1:0]            partial_len_i,
    // message-next pointer writes of the VOQs, the error queue and the wait
    // queues
    input  logic       [            1:0]            voq_next_we_i,
    input  logic       [ IBUF_PTR_W-1:0]            voq_next_idx_i  [         2],
    input  logic       [ IBUF_PTR_W-1:0]            voq_next_val_i  [         2],
    input  logic       [            1:0]            err_next_we_i,
    input  logic       [ IBUF_PTR_W-1:0]            err_next_idx_i  [         2],
    input  logic       [ IBUF_PTR_W-1:0]            err_next_val_i  [         2],
    input  logic                                    wait_next_we_i,
    input  logic       [ IBUF_PTR_W-1:0]            wait_next_idx_i,
    input  logic       [ IBUF_PTR_W-1:0]            wait_next_val_i,
    output logic       [ IBUF_PTR_W-1:0]            msg_next_o      [IBUF_DEPTH],
    output logic       [      LEN_W-1:0]            msg_len_o       [IBUF_DEPTH],
    output logic                                    msg_ordered_o   [IBUF_DEPTH],
    output logic       [       VC_W-1:0]            msg_vc_o        [IBUF_DEPTH],
    output logic       [ORDER_IDX_W-1:0]            msg_entry_o     [IBUF_DEPTH],
    output logic       [   DOMAIN_W-1:0]            msg_domain_o    [IBUF_DEPTH],
    output logic       [     NODE_W-1:0]            msg_dst_id_o    [IBUF_DEPTH],
    output logic       [      VOQ_W-1:0]            msg_voq_o       [IBUF_DEPTH],
    output logic                                    msg_lookup_o    [IBUF_DEPTH],
    // the rest of the unit holds no message
    input  logic                                    idle_i
);

  // Slot of the next stored flit. It is picked a cycle ahead from the
  // registered free mask, so that the many per-slot writes start at a flop.
  // A slot freed in this cycle can be picked from the next one.
  logic [IBUF_DEPTH-1:0] free_d, free_q;
  logic [IBUF_DEPTH-1:0] open_d, open_q;
  logic [IBUF_DEPTH-1:0] pick_gnt, spare_gnt, alloc_vec;
  logic [IBUF_PTR_W-1:0] pick_slot, spare_slot;
  logic pick_any, spare_any;
  logic [IBUF_PTR_W-1:0] alloc_slot_q;
  logic alloc_any_q;

  always_comb begin
    alloc_vec = '0;
    alloc_vec[alloc_slot_q] = 1'b1;
  end

  csw_prio_arb #(
      .N(IBUF_DEPTH)
  ) u_alloc_pick (
      .req_i(free_q),
      .gnt_o(pick_gnt),
      .idx_o(pick_slot),
      .any_o(pick_any)
  );

  csw_prio_arb #(
      .N(IBUF_DEPTH)
  ) u_alloc_spare (
      .req_i(free_q & ~alloc_vec),
      .gnt_o(spare_gnt),
      .idx_o(spare_slot),
      .any_o(spare_any)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_slot_q <= '0;
      alloc_any_q  <= 1'b1;
    end else begin
      alloc_slot_q <= store_i ? spare_slot : pick_slot;
      alloc_any_q  <= store_i ? spare_any : pick_any;
    end
  end

  assign alloc_slot_o = alloc_slot_q;

  // Buffer write
  logic [FLIT_W-1:0] store_data;
  hdr_t hdr, store_hdr;

  assign hdr = hdr_t'(rx_data_i[HDR_W-1:0]);

  always_comb begin
    store_hdr = hdr;
    if (store_poison_i) begin
      store_hdr.opcode = OP_DATA_ERR;
      store_hdr.status = ST_POISON;
    end
    store_data = rx_data_i;
    if (store_head_i) begin
      store_data[HDR_W-1:0] = store_hdr;
    end
    if (store_zero_i) begin
      store_data = '0;
    end
  end

  logic ram_re;
  logic [IBUF_PTR_W-1:0] ram_raddr;

  csw_ram_1r1w #(
      .DEPTH(IBUF_DEPTH),
      .WIDTH(FLIT_W)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (store_i),
      .waddr_i(alloc_slot_q),
      .wdata_i(store_data),
      .re_i   (ram_re),
      .raddr_i(ram_raddr),
      .rdata_o(fab_data_o)
  );

  // Fabric read, one flit per cycle from the grant on
  logic [IBUF_PTR_W-1:0] flit_next_q[IBUF_DEPTH];
  logic [  VC_IDX_W-1:0] slot_vc_q  [IBUF_DEPTH];
  logic rd_valid_q, rd_head_q;
  logic [IBUF_PTR_W-1:0] rd_slot_q;
  logic [LEN_W-1:0] rd_left_q;
  logic [PORT_W-1:0] rd_port_q;
  cls_e rd_cls_q;
  logic [VC_W-1:0] rd_vc_q;
  logic rd_more;

  // Read ahead. The RAM's read register holds the flit of mo_slot_q while
  // mo_valid_q; a store into that slot ends it. The named head is read in a
  // cycle with no grant and no message to stream.
  logic mo_valid_q;
  logic [IBUF_PTR_W-1:0] mo_slot_q;
  logic pf_held, pf_read, fast;
  logic [IBUF_PTR_W-1:0] pf_next;

  assign pf_held = GNT_REG && pf_valid_i && mo_valid_q && mo_slot_q == pf_slot_i;
  assign pf_read = GNT_REG && pf_valid_i && !pf_held && !alloc_gnt_i.valid && !rd_more;
  assign fast = GNT_REG && alloc_gnt_i.valid && alloc_gnt_i.fast && gnt_pf_i && pf_held;
  assign pf_next = flit_next_q[pf_slot_i];

  assign rd_more = rd_valid_q && rd_left_q != '0;
  assign ram_re = alloc_gnt_i.valid && !(fast && pf_len_i == '0) || rd_more || pf_read;
  assign ram_raddr = alloc_gnt_i.valid ? (fast ? pf_next : gnt_slot_i) :
      rd_more ? flit_next_q[rd_slot_q] : pf_slot_i;

  if (GNT_REG) begin : g_mo
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mo_valid_q <= 1'b0;
        mo_slot_q  <= '0;
      end else if (ram_re) begin
        mo_valid_q <= 1'b1;
        mo_slot_q  <= ram_raddr;
      end else if (store_i && alloc_slot_q == mo_slot_q) begin
        mo_valid_q <= 1'b0;
      end
    end
  end else begin : g_no_mo
    assign mo_valid_q = 1'b0;
    assign mo_slot_q  = '0;
    logic unused_pf;
    assign unused_pf = ^{pf_valid_i, pf_slot_i, pf_len_i, gnt_pf_i, alloc_gnt_i.fast};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_head_q <= 1'b0;
      rd_slot_q <= '0;
      rd_left_q <= '0;
      rd_port_q <= '0;
      rd_cls_q <= CLS_REQ;
      rd_vc_q <= '0;
    end else if (fast) begin
      // The head flit leaves now, from the read register
      rd_valid_q <= pf_len_i != '0;
      rd_head_q <= 1'b0;
      rd_slot_q <= pf_next;
      rd_left_q <= pf_len_i - 1'b1;
      rd_port_q <= alloc_gnt_i.port;
      rd_cls_q <= alloc_gnt_i.cls;
      rd_vc_q <= alloc_gnt_i.vc;
    end else if (alloc_gnt_i.valid) begin
      rd_valid_q <= 1'b1;
      rd_head_q <= 1'b1;
      rd_slot_q <= gnt_slot_i;
      rd_left_q <= gnt_len_i;
      rd_port_q <= alloc_gnt_i.port;
      rd_cls_q <= alloc_gnt_i.cls;
      rd_vc_q <= alloc_gnt_i.vc;
    end else if (rd_more) begin
      rd_head_q <= 1'b0;
      rd_slot_q <= flit_next_q[rd_slot_q];
      rd_left_q <= rd_left_q - 1'b1;
    end else begin
      rd_valid_q <= 1'b0;
    end
  end

  always_comb begin
    fab_meta_o = '0;
    fab_meta_o.valid = rd_valid_q;
    fab_meta_o.src_port = PORT_W'(PORT_ID);
    fab_meta_o.dst_port = rd_port_q;
    fab_meta_o.cls = rd_cls_q;
    fab_meta_o.vc = rd_vc_q;
    fab_meta_o.head = rd_head_q;
    fab_meta_o.last = rd_left_q == '0;
    if (fast) begin
      fab_meta_o.valid = 1'b1;
      fab_meta_o.dst_port = alloc_gnt_i.port;
      fab_meta_o.cls = alloc_gnt_i.cls;
      fab_meta_o.vc = alloc_gnt_i.vc;
      fab_meta_o.head = 1'b1;
      fab_meta_o.last = pf_len_i == '0;
    end
  end

  // Slot bookkeeping
  logic [IBUF_DEPTH-1:0] rd_free_vec, err_free_vec, coh_free_vec, store_vec, discard_vec, vc_slots;

  always_comb begin
    rd_free_vec = '0;
    err_free_vec = '0;
    coh_free_vec = '0;
    store_vec = '0;
    rd_free_vec[rd_slot_q] = rd_valid_q;
    if (fast) begin
      rd_free_vec[pf_slot_i] = 1'b1;
    end
    err_free_vec[err_free_slot_i] = err_free_valid_i;
    for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
      coh_free_vec[s] = (coh_free_valid_i && coh_free_slot_i == IBUF_PTR_W'(s)) ||
          (coh_drop_valid_i && coh_drop_slot_i == IBUF_PTR_W'(s));
    end
    store_vec[alloc_slot_q] = store_i;
    for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
      vc_slots[s] = slot_vc_q[s] == rx_vc_i;
    end
    discard_vec = link_up_i ? '0 : open_q;

    free_d = (free_q & ~store_vec) | rd_free_vec | err_free_vec | coh_free_vec | discard_vec;

    open_d = open_q;
    if (!link_up_i) begin
      open_d = '0;
    end else begin
      if (clear_open_i) begin
        open_d = open_d & ~vc_slots;
      end
      if (store_open_i) begin
        open_d = open_d | store_vec;
      end
    end
  end

  // Freed flits per VC for the credit return
  always_comb begin
    for (int unsigned v = 0; v < NUM_VCS; v++) begin
      free_inc_o[v] = '0;
      if (rd_valid_q && slot_vc_q[rd_slot_q] == VC_IDX_W'(v)) begin
        free_inc_o[v] = free_inc_o[v] + 1'b1;
      end
      if (fast && slot_vc_q[pf_slot_i] == VC_IDX_W'(v)) begin
        free_inc_o[v] = free_inc_o[v] + 1'b1;
      end
      if (coh_free_valid_i && slot_vc_q[coh_free_slot_i] == VC_IDX_W'(v)) begin
        free_inc_o[v] = free_inc_o[v] + 1'b1;
      end
      if (coh_drop_valid_i && slot_vc_q[coh_drop_slot_i] == VC_IDX_W'(v)) begin
        free_inc_o[v] = free_inc_o[v] + 1'b1;
      end
      if (err_free_valid_i && slot_vc_q[err_free_slot_i] == VC_IDX_W'(v)) begin
        free_inc_o[v] = free_inc_o[v] + 1'b1;
      end
      if (drop_credit_i && rx_vc_i == VC_IDX_W'(v)) begin
        free_inc_o[v] = free_inc_o[v] + 1'b1;
      end
      if (!link_up_i) begin
        free_inc_o[v] = free_inc_o[v] + INC_W'(open_flits_i[v]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
      open_q <= '0;
    end else begin
      free_q <= free_d;
      open_q <= open_d;
    end
  end

  // Flit chains and the rx VC of each slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        flit_next_q[s] <= '0;
        slot_vc_q[s]   <= '0;
      end
    end else begin
      if (store_i) begin
        slot_vc_q[alloc_slot_q] <= rx_vc_i;
      end
      if (store_i && link_flit_i) begin
        flit_next_q[last_slot_i] <= alloc_slot_q;
      end
    end
  end

  assign flit_next_o = flit_next_q;

  // Message facts and message-next pointers
  logic [IBUF_PTR_W-1:0] msg_next_q[IBUF_DEPTH];
  logic [LEN_W-1:0] msg_len_q[IBUF_DEPTH];
  logic msg_ordered_q[IBUF_DEPTH];
  logic [VC_W-1:0] msg_vc_q[IBUF_DEPTH];
  logic [ORDER_IDX_W-1:0] msg_entry_q[IBUF_DEPTH];
  logic [DOMAIN_W-1:0] msg_domain_q[IBUF_DEPTH];
  logic [NODE_W-1:0] msg_dst_id_q[IBUF_DEPTH];
  logic [VOQ_W-1:0] msg_voq_q[IBUF_DEPTH];
  logic msg_lookup_q[IBUF_DEPTH];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < IBUF_DEPTH; s++) begin
        msg_next_q[s] <= '0;
        msg_len_q[s] <= '0;
        msg_ordered_q[s] <= 1'b0;
        msg_vc_q[s] <= '0;
        msg_entry_q[s] <= '0;
        msg_domain_q[s] <= '0;
        msg_dst_id_q[s] <= '0;
        msg_voq_q[s] <= '0;
        msg_lookup_q[s] <= 1'b0;
      end
    end else begin
      if (store_head_i) begin
        msg_len_q[alloc_slot_q] <= hdr.len;
        msg_ordered_q[alloc_slot_q] <= hdr_ordered_i;
        msg_vc_q[alloc_slot_q] <= hdr_vc_i;
        msg_entry_q[alloc_slot_q] <= hdr_entry_i;
        msg_domain_q[alloc_slot_q] <= hdr.domain;
        msg_dst_id_q[alloc_slot_q] <= hdr.dst_id;
        msg_lookup_q[alloc_slot_q] <= hdr_lookup_i;
      end
      if (rel_route_i) begin
        msg_entry_q[rel_slot_i] <= rel_entry_i;
        msg_voq_q[rel_slot_i]   <= rel_voq_i;
      end
      if (hold_app_i) begin
        msg_voq_q[app_slot_i] <= app_voq_i;
      end
      if (job_partial_i) begin
        // Only the flits already stored are chained behind the header.
        msg_len_q[job_slot_i] <= partial_len_i;
      end
      for (int unsigned l = 0; l < 2; l++) begin
        if (voq_next_we_i[l]) begin
          msg_next_q[voq_next_idx_i[l]] <= voq_next_val_i[l];
        end
        if (err_next_we_i[l]) begin
          msg_next_q[err_next_idx_i[l]] <= err_next_val_i[l];
        end
      end
      if (wait_next_we_i) begin
        msg_next_q[wait_next_idx_i] <= wait_next_val_i;
      end
    end
  end


  assign msg_next_o = msg_next_q;
  assign msg_len_o = msg_len_q;
  assign msg_ordered_o = msg_ordered_q;
  assign msg_vc_o = msg_vc_q;
  assign msg_entry_o = msg_entry_q;
  assign msg_domain_o = msg_domain_q;
  assign msg_dst_id_o = msg_dst_id_q;
  assign msg_voq_o = msg_voq_q;
  assign msg_lookup_o = msg_lookup_q;

  logic unused_gnt;
  assign unused_gnt = ^{pick_gnt, spare_gnt, alloc_gnt_i.path};

  // Checks
  `CSW_ASSERT_INIT(
      ParamCheck,
      NUM_PORTS <= MAX_PORTS && VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS && (FLIT_W == 256 || FLIT_W == 512) && PORT_ID < MAX_PORTS)

  `CSW_ASSERT(StoreHasSlot, store_i |-> alloc_any_q && free_q[alloc_slot_q])
  `CSW_ASSERT(ReadFreeNotFree, rd_valid_q |-> !free_q[rd_slot_q])
  `CSW_ASSERT(CohFreeNotFree, coh_free_valid_i |-> !free_q[coh_free_slot_i])
  `CSW_ASSERT(DropFreeNotFree, coh_drop_valid_i |-> !free_q[coh_drop_slot_i])
  `CSW_ASSERT(ErrFreeNotFree, err_free_valid_i |-> !free_q[err_free_slot_i])
  `CSW_ASSERT(DiscardNotFree, (discard_vec & free_q) == '0)
  `CSW_ASSERT(
      FreesApart,
      (rd_free_vec & err_free_vec) == '0 && (rd_free_vec & discard_vec) == '0 && (err_free_vec & discard_vec) == '0 && (coh_free_vec & (rd_free_vec | err_free_vec | discard_vec)) == '0)
  `CSW_ASSERT(GrantAfterTail, alloc_gnt_i.valid |-> !rd_more)
  `CSW_ASSERT(FastOnIdleRead, fast |-> !rd_valid_q)
  `CSW_ASSERT(FastHeadStored, fast |-> !free_q[pf_slot_i])

  // Every writer of the message-next pointers targets its own slot
  logic [4:0] next_we_all;
  logic [IBUF_PTR_W-1:0] next_idx_all[5];
  logic next_writes_apart;

  assign next_we_all = {wait_next_we_i, err_next_we_i, voq_next_we_i};
  assign next_idx_all = '{
          voq_next_idx_i[0],
          voq_next_idx_i[1],
          err_next_idx_i[0],
          err_next_idx_i[1],
          wait_next_idx_i
      };

  always_comb begin
    next_writes_apart = 1'b1;
    for (int unsigned i = 0; i < 5; i++) begin
      for (int unsigned j = i + 1; j < 5; j++) begin
        if (next_we_all[i] && next_we_all[j] && next_idx_all[i] == next_idx_all[j]) begin
          next_writes_apart = 1'b0;
        end
      end
    end
  end

  `CSW_ASSERT(NextWritesApart, next_writes_apart)

`ifndef SYNTHESIS
  // Slot count kept apart from the free mask, so a double free shows up
  int unsigned used_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_count_q <= 0;
    end else begin
      used_count_q <= used_count_q + 32'(store_i) - $countones(rd_free_vec) -
          $countones(err_free_vec) - $countones(coh_free_vec) - $countones(discard_vec);
    end
  end

  `CSW_ASSERT(FreePlusUsed, $countones(free_q) + used_count_q == IBUF_DEPTH)
  `CSW_ASSERT(NoLeak, idle_i && !rd_valid_q |-> free_q == '1)
`endif

endmodule
