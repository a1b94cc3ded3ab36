// Egress transaction layer definitions

package pza_egress_pkg;
  import pza_pkg::*;

  localparam int unsigned BOOKED_W = 7;
  localparam int unsigned LOCAL_DEPTH = 4;
  localparam int unsigned INTX_WIRES = 4;
  localparam int unsigned NP_PENDING_W = 6;

  // Switch-generated TLP in the local queue
  typedef struct packed {
    local_tlp_t tlp;
    logic unsupported;  // UR answer for the port's own ingress
  } local_entry_t;

  // Strapped beat width of a slot in DWs
  function automatic logic [5:0] strapped_dw(lane_mode_e mode, int unsigned slot);
    int unsigned lanes_dw;
    case (mode)
      LANE_MODE_X16: lanes_dw = 32;
      LANE_MODE_X8: lanes_dw = 16;
      default: lanes_dw = 8;
    endcase
    if (slot == 0 || lanes_dw > slot_dw(slot)) lanes_dw = slot_dw(slot);
    return 6'(lanes_dw);
  endfunction

  // Flow control class of a header
  function automatic tlp_class_e header_class(tlp_hdr_t hdr);
    logic [4:0] kind;
    kind = hdr_type(hdr);
    if (kind[4:1] == 4'b0101) return CLASS_CPL;
    if (kind[4:3] == 2'b10) return CLASS_P;
    if (kind == TYPE_MEM && hdr_has_data(hdr)) return CLASS_P;
    return CLASS_NP;
  endfunction

  // Byte Count and Lower Address a completion of this request carries, for
  // the tracker's completer-abort answer. Memory reads count the enabled bytes
  // (PCI Express Base Specification, Revision 5.0, Section 2.3.1.1); every
  // other non-posted request is answered with a count of 4 at address 0.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cpl_info_t request_cpl_info(tlp_hdr_t hdr);
    cpl_info_t info;
    logic [3:0] first_be;
    logic [3:0] last_be;
    logic [12:0] bytes;
    logic [1:0] first_offset;
    logic [1:0] last_gap;
    first_be = hdr_first_be(hdr);
    last_be = hdr_last_be(hdr);
    info.requester_id = hdr_requester_id(hdr);
    info.tag = hdr_request_tag(hdr);
    info.tc = hdr_tc(hdr);
    info.attr = hdr_attr(hdr);
    info.locked = (hdr_type(hdr) == TYPE_MEM_LOCKED);
    casez (first_be)
      4'b???1: first_offset = 2'd0;
      4'b??10: first_offset = 2'd1;
      4'b?100: first_offset = 2'd2;
      4'b1000: first_offset = 2'd3;
      default: first_offset = 2'd0;
    endcase
    casez (last_be)
      4'b1???: last_gap = 2'd0;
      4'b01??: last_gap = 2'd1;
      4'b001?: last_gap = 2'd2;
      default: last_gap = 2'd3;
    endcase
    if (hdr_length(hdr) == 11'd1) begin
      casez (first_be)
        4'b1??1: bytes = 13'd4;
        4'b01?1, 4'b1?10: bytes = 13'd3;
        4'b0011, 4'b0110, 4'b1100: bytes = 13'd2;
        default: bytes = 13'd1;
      endcase
    end else begin
      bytes = {hdr_length(hdr), 2'b00} - 13'(first_offset) - 13'(last_gap);
    end
    if (hdr_type(hdr) [4:1] == 4'b0000 && !hdr_has_data(hdr)) begin
      info.byte_count = bytes[11:0];
      info.lower_address = {hdr_address(hdr) [6:2], first_offset};
    end else begin
      info.byte_count = 12'd4;
      info.lower_address = '0;
    end
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Data credits of a payload, without the digest
  function automatic logic [DATA_CREDIT_W-1:0] payload_data_credits(logic [10:0] payload_dw,
                                                                    logic digest);
    return (DATA_CREDIT_W'(payload_dw) - DATA_CREDIT_W'(digest) + DATA_CREDIT_W'(3)) >> 2;
  endfunction

  // Header credits a booking debits. A clear marker is booked with one as
  // well, and each further Deassert_INTx it sends takes its own at transmit.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] booked_hdr_credits(intx_op_e op);
    return 3'd1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // INTx operation of a message header
  function automatic intx_op_e header_intx_op(tlp_hdr_t hdr);
    if (hdr_type(hdr) [4:3] != 2'b10 || hdr_message_code(hdr) [7:3] != MSG_ASSERT_INTA[7:3]) begin
      return INTX_NONE;
    end
    return hdr_message_code(hdr) [2] ? INTX_DEASSERT : INTX_ASSERT;
  endfunction

  // Assert_INTx or Deassert_INTx of the upstream port
  function automatic tlp_hdr_t intx_header(logic assert_wire, logic [1:0] wire_index,
                                           logic [15:0] requester_id);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0][31:29] = FMT_4DW_NO_DATA;
    hdr[0][28:24] = {TYPE_MSG_BASE[4:3], MSG_ROUTE_LOCAL};
    hdr[1][31:16] = requester_id;
    hdr[1][7:0] = (assert_wire ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) + 8'(wire_index);
    return hdr;
  endfunction

endpackage
