// Ingress private definitions

package pza_ingress_pkg;

  import pza_pkg::*;

  // Receive buffer addressing
  localparam int unsigned QUAD_SEL_W = 2;
  localparam int unsigned GRANULE_ADDR_W = QUAD_SEL_W + RX_SUB_ADDR_W;
  localparam int unsigned HDR_ROW_W = QUAD_SEL_W + RX_HDR_ADDR_W;
  localparam int unsigned HDR_BANK_W = 3;
  localparam int unsigned SUB_BANK_W = 3;
  localparam int unsigned GRANULE_COUNT_W = 9;
  localparam int unsigned GRANULE_FIELD_W = RX_GROUP_BITS / SUB_BANKS;
  localparam int unsigned MAX_BEAT_GRANULES = 9;
  localparam int unsigned MAX_BEAT_HEADERS = 8;

  // Per-bank tables above this size go to register-file macros on ASAP7. Each
  // bank's slice stays under the flow's 4,096-bit limit, but together they
  // would be half the unit's cells in flops.
  localparam int unsigned TABLE_FLOP_BITS = 512;

  typedef logic [GRANULE_ADDR_W-1:0] granule_addr_t;
  typedef logic [HDR_ROW_W-1:0] hdr_row_t;
  typedef logic [GRANULE_COUNT_W-1:0] granule_count_t;
  typedef granule_addr_t [SUB_BANKS-1:0] group_row_t;

  // Each accessor reads only its own field
  /* verilator lint_off UNUSEDSIGNAL */

  // Header index: row counted across the quads, then bank, so it stays dense
  localparam int unsigned HDR_DENSE_ROW_W = HDR_INDEX_W - HDR_BANK_W;

  // Row within a bank's tables, counted across the quads
  function automatic logic [HDR_DENSE_ROW_W-1:0] hdr_row_dense(hdr_row_t row);
    return HDR_DENSE_ROW_W'(row[HDR_ROW_W-1-:QUAD_SEL_W]) * HDR_DENSE_ROW_W'(RX_HDR_ROWS) +
        HDR_DENSE_ROW_W'(row[RX_HDR_ADDR_W-1:0]);
  endfunction

  function automatic hdr_index_t make_hdr_index(hdr_row_t row, logic [HDR_BANK_W-1:0] bank);
    return hdr_index_t'({hdr_row_dense(row), bank});
  endfunction

  function automatic logic [HDR_BANK_W-1:0] hdr_index_bank(hdr_index_t index);
    return index[HDR_BANK_W-1:0];
  endfunction

  function automatic hdr_row_t hdr_index_row(hdr_index_t index);
    logic [HDR_DENSE_ROW_W-1:0] dense_row;
    logic [QUAD_SEL_W-1:0] quad;
    dense_row = index[HDR_BANK_W+:HDR_DENSE_ROW_W];
    quad = '0;
    for (int unsigned step = 1; step < 4; step++) begin
      if (dense_row >= HDR_DENSE_ROW_W'(step * RX_HDR_ROWS)) quad = QUAD_SEL_W'(step);
    end
    return {
      quad, RX_HDR_ADDR_W'(dense_row - HDR_DENSE_ROW_W'(quad) * HDR_DENSE_ROW_W'(RX_HDR_ROWS))
    };
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Port-indexed selects that stay inside the nine ports
  function automatic logic port_bit(port_mask_t mask, port_t port);
    logic value;
    value = 1'b0;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      if (port == port_t'(index)) value = mask[index];
    end
    return value;
  endfunction

  function automatic bandwidth_t port_bandwidth(logic [NUM_PORTS-1:0][10:0] bandwidth, port_t port);
    bandwidth_t value;
    value = '0;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      if (port == port_t'(index)) value = bandwidth[index];
    end
    return value;
  endfunction

  // Only the enables are read from the selected bridge
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic route_bridge_t port_bridge(route_table_t route_table, port_t port);
    route_bridge_t value;
    value = '0;
    for (int unsigned index = 0; index < NUM_PORTS; index++) begin
      if (port == port_t'(index)) value = route_table[index];
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Group row image as stored in the group table
  function automatic logic [RX_GROUP_BITS-1:0] pack_group_row(group_row_t row);
    logic [RX_GROUP_BITS-1:0] image;
    image = '0;
    for (int unsigned bank = 0; bank < SUB_BANKS; bank++) begin
      image[bank*GRANULE_FIELD_W+:GRANULE_ADDR_W] = row[bank];
    end
    return image;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic group_row_t unpack_group_row(logic [RX_GROUP_BITS-1:0] image);
    group_row_t row;
    for (int unsigned bank = 0; bank < SUB_BANKS; bank++) begin
      row[bank] = image[bank*GRANULE_FIELD_W+:GRANULE_ADDR_W];
    end
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Flow control class of a header, from the type and whether it carries data
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tlp_class_e header_class(logic [2:0] fmt, logic [4:0] tlp_type);
    if (tlp_type == TYPE_CPL || tlp_type == TYPE_CPL_LOCKED) return CLASS_CPL;
    if (tlp_type[4:3] == 2'b10) return CLASS_P;
    if (tlp_type == TYPE_MEM && fmt[1]) return CLASS_P;
    return CLASS_NP;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Data credits of a TLP, one per 16 bytes of Length
  function automatic granule_count_t data_credits(logic has_data, logic [9:0] length_field);
    logic [10:0] length_dw;
    length_dw = (length_field == 10'd0) ? 11'd1024 : {1'b0, length_field};
    if (!has_data) return '0;
    return granule_count_t'((length_dw + 11'd3) >> 2);
  endfunction

  // Stored payload DWs: Length plus the digest when TD is set
  function automatic logic [10:0] stored_payload_dw(logic has_data, logic [9:0] length_field,
                                                    logic digest);
    logic [10:0] length_dw;
    length_dw = (length_field == 10'd0) ? 11'd1024 : {1'b0, length_field};
    if (!has_data) return 11'(digest);
    return length_dw + 11'(digest);
  endfunction

  // Byte count of a whole request from Length and byte enables
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [12:0] request_byte_count(logic [10:0] length_dw, logic [3:0] first_be,
                                                     logic [3:0] last_be);
    logic [12:0] total;
    logic [ 1:0] head_skip;
    logic [ 1:0] tail_skip;
    if (length_dw == 11'd1) begin
      casez (first_be)
        4'b1??1: return 13'd4;
        4'b01?1, 4'b1?10: return 13'd3;
        4'b0011, 4'b0110, 4'b1100: return 13'd2;
        default: return 13'd1;
      endcase
    end
    head_skip = first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : 2'd3;
    tail_skip = last_be[3] ? 2'd0 : last_be[2] ? 2'd1 : last_be[1] ? 2'd2 : 2'd3;
    total = {length_dw, 2'b00};
    return total - 13'(head_skip) - 13'(tail_skip);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [1:0] first_byte_offset(logic [3:0] first_be);
    return first_be[0] ? 2'd0 : first_be[1] ? 2'd1 : first_be[2] ? 2'd2 : first_be[3] ? 2'd3 : 2'd0;
  endfunction

  // Credits a class may still take in the session, negative once the partner overruns them
  localparam int unsigned HEADROOM_W = 16;

  typedef logic [HEADROOM_W-1:0] headroom_t;
  typedef headroom_t [NUM_CLASSES-1:0] class_headroom_t;

  // One header leaving the parser
  typedef struct packed {
    tlp_hdr_t hdr;
    logic [3:0] granules_before;  // granules of this beat ahead of the TLP's first
    granule_count_t expected_granules;
    tlp_class_e tlp_class;
    granule_count_t credits;
    logic cfg_write;
  } parse_hdr_t;

  // One granule leaving the parser
  typedef struct packed {
    logic [RX_GRANULE_BITS-1:0] data;
    logic continuing;  // belongs to the TLP carried in from the last beat
    logic [2:0] header;  // otherwise the TLP of this header slot
  } parse_granule_t;

  // One TLP end leaving the parser
  typedef struct packed {
    logic continuing;
    logic [2:0] header;
    logic has_header;  // the header was complete
    logic link_good;
    logic length_ok;
    tlp_class_e tlp_class;
    granule_count_t credits;
    logic [10:0] dws;
  } parse_end_t;

  // In-order record of one stored or dropped header
  typedef struct packed {
    logic stored;
    logic cfg_write;
    logic [HDR_BANK_W-1:0] bank;
    hdr_row_t row;
    group_index_t group_row;
  } order_record_t;

  // Outcome of the header checks and route lookup
  typedef struct packed {
    route_kind_e kind;
    port_t egress;
    tlp_class_e tlp_class;
    logic convert_type0;
    intx_op_e intx_op;
    logic [1:0] intx_pin;
    logic malformed;
    logic poisoned;
    logic unsupported;
    logic unexpected_completion;
    logic [2:0] error_message;
  } route_result_t;

  // Start details of a stored header, read by the transfer reader
  typedef struct packed {
    logic [SUB_BANK_W-1:0] first_bank;
    tlp_class_e tlp_class;
    granule_count_t credits;
  } start_info_t;

  // End status of a stored header
  typedef struct packed {
    logic done;
    logic link_good;
    logic length_ok;
    logic overflow;
  } end_status_t;

  // Group row waiting for the group table write port
  typedef struct packed {
    group_index_t index;
    group_row_t   row;
    group_index_t next;
  } group_write_t;

  // Job of the transfer reader
  typedef struct packed {
    logic transfer;  // send on the crossbar
    logic release_storage;  // free header and granules at the end
    logic internal;  // storage of a TLP dropped inside the ingress
    desc_t desc;
  } reader_job_t;

endpackage
