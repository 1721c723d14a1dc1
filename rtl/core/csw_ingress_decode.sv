// Header checks of a message's first flit
`include "csw_assert.svh"

module csw_ingress_decode
  import csw_pkg::*;
#(
    parameter int unsigned VCS_PER_CLASS = 2,
    parameter bit          FILTER        = 1'b0
) (
    input  hdr_t             hdr_i,
    input  side_t            side_i,
    output logic             malformed_o,
    output logic             ordered_o,
    output logic  [VC_W-1:0] vc_o,
    output logic             poisoned_o,
    // slice operation of the message, filter builds only
    output logic             cop_valid_o,
    output cop_e             cop_kind_o,
    output logic             cop_consume_o,
    output logic             cop_hold_o
);

  localparam int unsigned NUM_DOMAINS = 2 ** DOMAIN_W;

  // Ordered traffic leaves on VC domain mod VCS_PER_CLASS
  function automatic logic [VC_W-1:0] domain_vc(logic [DOMAIN_W-1:0] domain);
    logic [VC_W-1:0] vc;
    vc = '0;
    for (int unsigned d = 0; d < NUM_DOMAINS; d++) begin
      if (domain == DOMAIN_W'(d)) begin
        vc = VC_W'(d % VCS_PER_CLASS);
      end
    end
    return vc;
  endfunction

  function automatic logic opcode_known(opcode_e opcode);
    unique case (opcode)
      OP_RD_SHARED, OP_RD_OWN, OP_RD_CUR, OP_CLEAN_EVICT,
      OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR, OP_BI_SNP,
      OP_RSP_I, OP_RSP_S, OP_RSP_FLT, OP_CMP, OP_BI_RSP, OP_RSP_ERR, OP_CMP_ERR,
      OP_RSP_I_DATA, OP_RSP_S_DATA, OP_CMP_DATA, OP_WRITE_BACK, OP_WR_POSTED, OP_DATA_ERR:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // Malformed rules
  always_comb begin
    logic len_ok, id_ok;
    len_ok = (side_i.cls == CLS_DAT) ?
        (hdr_i.len != '0 && 32'(hdr_i.len) <= MAX_PAYLOAD_FLITS) : (hdr_i.len == '0);
    id_ok = 1'b1;
    // Only a filter consumes messages to the switch itself
    if (hdr_i.dst_id == NODE_SWITCH && (!FILTER || hdr_i.opcode != OP_BI_RSP)) begin
      id_ok = 1'b0;
    end
    if (hdr_i.dst_id == NODE_BCAST &&
        !(hdr_i.opcode inside {OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR})) begin
      id_ok = 1'b0;
    end
    malformed_o = !opcode_known(hdr_i.opcode) || (opcode_class(hdr_i.opcode) != side_i.cls) ||
        !len_ok || (side_i.last != (hdr_i.len == '0)) || !id_ok;
  end

  // With a filter, a data message with mcast set is a snoop answer and is
  // never ordered. The ordering tracker applies the same rule to departures.
  assign ordered_o = hdr_i.ordered &&
      (side_i.cls == CLS_REQ || (side_i.cls == CLS_DAT && !(FILTER && hdr_i.mcast)));
  assign vc_o = domain_vc(hdr_i.domain);
  assign poisoned_o = (side_i.cls == CLS_DAT) && hdr_i.poison;

  // Slice operations
  always_comb begin
    cop_valid_o = 1'b0;
    cop_kind_o  = COP_LOOKUP;
    if (FILTER) begin
      if (hdr_i.opcode inside {OP_RD_SHARED, OP_RD_OWN}) begin
        cop_valid_o = 1'b1;
        cop_kind_o  = COP_LOOKUP;
      end else if (hdr_i.dst_id == NODE_BCAST &&
                   hdr_i.opcode inside {OP_SNP_SHARED, OP_SNP_INV, OP_SNP_CUR}) begin
        cop_valid_o = 1'b1;
        cop_kind_o  = COP_SNOOP;
      end else if (hdr_i.mcast &&
                   hdr_i.opcode inside {OP_RSP_I, OP_RSP_S, OP_RSP_I_DATA, OP_RSP_S_DATA}) begin
        cop_valid_o = 1'b1;
        cop_kind_o  = COP_COUNT;
      end else if (hdr_i.opcode == OP_CMP) begin
        cop_valid_o = 1'b1;
        cop_kind_o  = COP_EVICT_DONE;
      end else if (hdr_i.dst_id == NODE_SWITCH && hdr_i.opcode == OP_BI_RSP) begin
        cop_valid_o = 1'b1;
        cop_kind_o  = COP_BI_RSP;
      end
    end
  end

  assign cop_consume_o = cop_valid_o && (cop_kind_o == COP_SNOOP || cop_kind_o == COP_BI_RSP);
  assign cop_hold_o = cop_valid_o &&
      (cop_kind_o == COP_LOOKUP || cop_kind_o == COP_COUNT || cop_kind_o == COP_EVICT_DONE);

  logic unused_fields;
  assign unused_fields = ^{hdr_i, side_i};

  // Checks
  `CSW_ASSERT_INIT(ParamCheck, VCS_PER_CLASS >= 1 && VCS_PER_CLASS <= MAX_VCS_PER_CLASS)

endmodule
