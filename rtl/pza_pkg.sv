// Piacenza-PCIeSW shared definitions

package pza_pkg;

  // Ports, quads and slots
  localparam int unsigned NUM_PORTS = 9;
  localparam int unsigned NUM_DOWN_PORTS = 8;
  localparam int unsigned NUM_QUADS = 12;
  localparam int unsigned PORT_W = 4;
  localparam int unsigned QUAD_DW = 8;
  localparam int unsigned MAX_DW = 32;
  localparam int unsigned DW_BITS = 32;
  localparam int unsigned QUAD_BITS = QUAD_DW * DW_BITS;
  localparam int unsigned MAX_BITS = MAX_DW * DW_BITS;
  localparam int unsigned UPSTREAM_PORT = 0;

  // Local requester of an egress tree (the egress's own TLP queue)
  localparam int unsigned LOCAL_REQUESTER = NUM_PORTS;
  localparam int unsigned NUM_REQUESTERS = NUM_PORTS + 1;

  typedef logic [PORT_W-1:0] port_t;
  typedef logic [NUM_PORTS-1:0] port_mask_t;

  // Lane strap, sampled when rst_n is released
  typedef enum logic [1:0] {
    LANE_MODE_X16 = 2'd0,
    LANE_MODE_X8  = 2'd1,
    LANE_MODE_X4  = 2'd2
  } lane_mode_e;

  // Slot widths in DWs: slot 0 to 2 are x16, 3 and 4 x8, 5 to 8 x4
  function automatic int unsigned slot_dw(int unsigned slot);
    if (slot <= 2) return 32;
    if (slot <= 4) return 16;
    return 8;
  endfunction

  // Widest first beat offered beside a packet's last beat, a whole x16 row
  localparam int unsigned NEXT_DW = MAX_DW;
  localparam int unsigned NEXT_BITS = NEXT_DW * DW_BITS;

  function automatic int unsigned next_beat_dw(int unsigned dw);
    return (dw < NEXT_DW) ? dw : NEXT_DW;
  endfunction

  function automatic int unsigned slot_quads(int unsigned slot);
    return slot_dw(slot) / QUAD_DW;
  endfunction

  // Bookings an ingress slot holds, sized for one-row packets at peak TLP rate
  function automatic int unsigned slot_bookings(int unsigned slot);
    if (slot <= 2) return 12;
    return 10;
  endfunction

  // Bookings an ingress slot holds in its ordering queue's hand-over, the reader
  // holding the rest. An x16 ingress accepted every cycle has a booking in each
  // of the three cycles to the reader's take.
  function automatic int unsigned handover_bookings(int unsigned slot);
    return (slot <= 2) ? 4 : 3;
  endfunction

  // Output staging rows of an egress slot
  function automatic int unsigned slot_staging_rows(int unsigned slot);
    if (slot <= 2) return 24;
    if (slot <= 4) return 16;
    return 12;
  endfunction

  // Strapped port width in quads (0 for an unused slot)
  function automatic int unsigned port_quads(lane_mode_e mode, int unsigned port);
    if (port == 0) return 4;
    case (mode)
      LANE_MODE_X16: return (port <= 2) ? 4 : 0;
      LANE_MODE_X8: return (port <= 4) ? 2 : 0;
      default: return (port <= 8) ? 1 : 0;
    endcase
  endfunction

  // First quad of a port; the port's control signals use this quad
  function automatic int unsigned port_first_quad(lane_mode_e mode, int unsigned port);
    if (port == 0) return 0;
    case (mode)
      LANE_MODE_X16: return (port <= 2) ? 4 + 4 * (port - 1) : 0;
      LANE_MODE_X8: return (port <= 4) ? 4 + 2 * (port - 1) : 0;
      default: return 4 + port - 1;
    endcase
  endfunction

  // Port that owns a quad under a strap
  function automatic int unsigned quad_port(lane_mode_e mode, int unsigned quad);
    if (quad < 4) return 0;
    case (mode)
      LANE_MODE_X16: return 1 + (quad - 4) / 4;
      LANE_MODE_X8: return 1 + (quad - 4) / 2;
      default: return 1 + quad - 4;
    endcase
  endfunction

  // Strap values 2 and 3 both select x4
  function automatic lane_mode_e lane_mode_normalize(lane_mode_e mode);
    if (mode == LANE_MODE_X8 || mode == LANE_MODE_X16) return mode;
    return LANE_MODE_X4;
  endfunction

  function automatic port_mask_t active_ports(lane_mode_e mode);
    case (mode)
      LANE_MODE_X16: return 9'b0_0000_0111;
      LANE_MODE_X8: return 9'b0_0001_1111;
      default: return 9'b1_1111_1111;
    endcase
  endfunction

  // PHY link status encodings
  typedef logic [4:0] link_width_t;  // trained lanes: 1, 2, 4, 8 or 16
  typedef logic [2:0] link_rate_t;  // 1 = 2.5 GT/s up to 5 = 32 GT/s

  // TLP header, DW0 first, byte 0 of each DW in bits 31:24
  localparam int unsigned HDR_DW = 4;
  typedef logic [HDR_DW-1:0][DW_BITS-1:0] tlp_hdr_t;

  typedef enum logic [2:0] {
    FMT_3DW_NO_DATA = 3'b000,
    FMT_4DW_NO_DATA = 3'b001,
    FMT_3DW_DATA = 3'b010,
    FMT_4DW_DATA = 3'b011,
    FMT_PREFIX = 3'b100
  } tlp_fmt_e;

  // Type field values (5 bits)
  localparam logic [4:0] TYPE_MEM = 5'b00000;
  localparam logic [4:0] TYPE_MEM_LOCKED = 5'b00001;
  localparam logic [4:0] TYPE_IO = 5'b00010;
  localparam logic [4:0] TYPE_CFG0 = 5'b00100;
  localparam logic [4:0] TYPE_CFG1 = 5'b00101;
  localparam logic [4:0] TYPE_CPL = 5'b01010;
  localparam logic [4:0] TYPE_CPL_LOCKED = 5'b01011;
  localparam logic [4:0] TYPE_MSG_BASE = 5'b10000;  // 10rrr, rrr is the message routing

  // Message routing subfield
  localparam logic [2:0] MSG_ROUTE_ROOT = 3'b000;
  localparam logic [2:0] MSG_ROUTE_ADDRESS = 3'b001;
  localparam logic [2:0] MSG_ROUTE_ID = 3'b010;
  localparam logic [2:0] MSG_ROUTE_BROADCAST = 3'b011;
  localparam logic [2:0] MSG_ROUTE_LOCAL = 3'b100;
  localparam logic [2:0] MSG_ROUTE_GATHER = 3'b101;

  // Message codes used by the switch
  localparam logic [7:0] MSG_ASSERT_INTA = 8'h20;
  localparam logic [7:0] MSG_ASSERT_INTD = 8'h23;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_DEASSERT_INTD = 8'h27;
  localparam logic [7:0] MSG_PM_ACTIVE_STATE_NAK = 8'h14;
  localparam logic [7:0] MSG_PM_PME = 8'h18;
  localparam logic [7:0] MSG_PME_TURN_OFF = 8'h19;
  localparam logic [7:0] MSG_PME_TO_ACK = 8'h1B;
  localparam logic [7:0] MSG_ERR_COR = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL = 8'h33;
  localparam logic [7:0] MSG_UNLOCK = 8'h00;
  localparam logic [7:0] MSG_SET_SLOT_POWER_LIMIT = 8'h50;
  localparam logic [7:0] MSG_VENDOR_TYPE0 = 8'h7E;
  localparam logic [7:0] MSG_VENDOR_TYPE1 = 8'h7F;

  // Completion status
  typedef enum logic [2:0] {
    CPL_SC  = 3'b000,
    CPL_UR  = 3'b001,
    CPL_CRS = 3'b010,
    CPL_CA  = 3'b100
  } cpl_status_e;

  // Header field access
  // Each accessor reads only its own field of the header.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] hdr_fmt(tlp_hdr_t hdr);
    return hdr[0][31:29];
  endfunction

  function automatic logic [4:0] hdr_type(tlp_hdr_t hdr);
    return hdr[0][28:24];
  endfunction

  function automatic logic [2:0] hdr_tc(tlp_hdr_t hdr);
    return hdr[0][22:20];
  endfunction

  // Attr[2] is IDO, Attr[1] RO, Attr[0] No Snoop
  function automatic logic [2:0] hdr_attr(tlp_hdr_t hdr);
    return {hdr[0][18], hdr[0][13:12]};
  endfunction

  function automatic logic hdr_td(tlp_hdr_t hdr);
    return hdr[0][15];
  endfunction

  function automatic logic hdr_ep(tlp_hdr_t hdr);
    return hdr[0][14];
  endfunction

  // Length in DWs, 0 encodes 1,024
  function automatic logic [10:0] hdr_length(tlp_hdr_t hdr);
    return (hdr[0][9:0] == 10'd0) ? 11'd1024 : {1'b0, hdr[0][9:0]};
  endfunction

  function automatic logic hdr_has_data(tlp_hdr_t hdr);
    return hdr[0][30];
  endfunction

  function automatic logic hdr_is_4dw(tlp_hdr_t hdr);
    return hdr[0][29];
  endfunction

  function automatic logic [15:0] hdr_requester_id(tlp_hdr_t hdr);
    return hdr[1][31:16];
  endfunction

  // Requests carry the 10-bit tag as T9 (DW0 bit 23), T8 (DW0 bit 19) and DW1 bits 15:8
  function automatic logic [9:0] hdr_request_tag(tlp_hdr_t hdr);
    return {hdr[0][23], hdr[0][19], hdr[1][15:8]};
  endfunction

  function automatic logic [3:0] hdr_last_be(tlp_hdr_t hdr);
    return hdr[1][7:4];
  endfunction

  function automatic logic [3:0] hdr_first_be(tlp_hdr_t hdr);
    return hdr[1][3:0];
  endfunction

  function automatic logic [7:0] hdr_message_code(tlp_hdr_t hdr);
    return hdr[1][7:0];
  endfunction

  function automatic logic [63:0] hdr_address(tlp_hdr_t hdr);
    return hdr_is_4dw(hdr) ? {hdr[2], hdr[3][31:2], 2'b00} : {32'd0, hdr[2][31:2], 2'b00};
  endfunction

  // Configuration requests: bus, device, function and register
  function automatic logic [15:0] hdr_cfg_target_id(tlp_hdr_t hdr);
    return hdr[2][31:16];
  endfunction

  function automatic logic [9:0] hdr_cfg_register(tlp_hdr_t hdr);
    return {hdr[2][11:8], hdr[2][7:2]};
  endfunction

  // Completions: completer ID, status, byte count, requester ID, tag, lower address
  function automatic logic [15:0] hdr_completer_id(tlp_hdr_t hdr);
    return hdr[1][31:16];
  endfunction

  function automatic logic [2:0] hdr_cpl_status(tlp_hdr_t hdr);
    return hdr[1][15:13];
  endfunction

  function automatic logic [11:0] hdr_cpl_byte_count(tlp_hdr_t hdr);
    return hdr[1][11:0];
  endfunction

  function automatic logic [15:0] hdr_cpl_requester_id(tlp_hdr_t hdr);
    return hdr[2][31:16];
  endfunction

  function automatic logic [9:0] hdr_cpl_tag(tlp_hdr_t hdr);
    return {hdr[0][23], hdr[0][19], hdr[2][15:8]};
  endfunction

  function automatic logic [6:0] hdr_cpl_lower_address(tlp_hdr_t hdr);
    return hdr[2][6:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Traffic classes of flow control and ordering
  typedef enum logic [1:0] {
    CLASS_P   = 2'd0,
    CLASS_NP  = 2'd1,
    CLASS_CPL = 2'd2
  } tlp_class_e;

  localparam int unsigned NUM_CLASSES = 3;

  // Flow control credits: header credits modulo 2^12, data credits (16 bytes) modulo 2^16
  localparam int unsigned HDR_CREDIT_W = 12;
  localparam int unsigned DATA_CREDIT_W = 16;

  typedef struct packed {
    logic hdr_infinite;
    logic data_infinite;
    logic [HDR_CREDIT_W-1:0] hdr;
    logic [DATA_CREDIT_W-1:0] data;
  } fc_credit_t;

  typedef fc_credit_t [NUM_CLASSES-1:0] fc_credit_set_t;

  // DLLP types (byte 0)
  localparam logic [7:0] DLLP_ACK = 8'h00;
  localparam logic [7:0] DLLP_MR_INIT = 8'h01;
  localparam logic [7:0] DLLP_DATA_LINK_FEATURE = 8'h02;
  localparam logic [7:0] DLLP_NAK = 8'h10;
  localparam logic [7:0] DLLP_PM_ENTER_L1 = 8'h20;
  localparam logic [7:0] DLLP_PM_ENTER_L23 = 8'h21;
  localparam logic [7:0] DLLP_PM_ACTIVE_STATE_REQUEST_L1 = 8'h23;
  localparam logic [7:0] DLLP_PM_REQUEST_ACK = 8'h24;
  localparam logic [7:0] DLLP_VENDOR = 8'h30;
  localparam logic [3:0] DLLP_INITFC1_P = 4'h4;
  localparam logic [3:0] DLLP_INITFC1_NP = 4'h5;
  localparam logic [3:0] DLLP_INITFC1_CPL = 4'h6;
  localparam logic [3:0] DLLP_INITFC2_P = 4'hC;
  localparam logic [3:0] DLLP_INITFC2_NP = 4'hD;
  localparam logic [3:0] DLLP_INITFC2_CPL = 4'hE;
  localparam logic [3:0] DLLP_UPDATEFC_P = 4'h8;
  localparam logic [3:0] DLLP_UPDATEFC_NP = 4'h9;
  localparam logic [3:0] DLLP_UPDATEFC_CPL = 4'hA;

  // DLLP as carried on the stream: DW0 is the body, DW1 bits 31:16 the CRC-16
  typedef struct packed {
    logic [31:0] body;
    logic [15:0] crc;
    logic [15:0] pad;
  } dllp_t;

  localparam int unsigned SEQ_W = 12;
  typedef logic [SEQ_W-1:0] seq_t;

  // Link layer state seen by other units
  typedef enum logic [1:0] {
    DL_INACTIVE = 2'd0,
    DL_INIT = 2'd1,
    DL_ACTIVE = 2'd2
  } dl_state_e;

  // Receive buffer sizes per x16 port, per quad a quarter
  localparam int unsigned GRANULE_BYTES = 16;
  localparam int unsigned SUB_BANKS = 8;
  localparam int unsigned HDR_INDEX_W = 10;
  localparam int unsigned GROUP_INDEX_W = 10;
  typedef logic [HDR_INDEX_W-1:0] hdr_index_t;
  typedef logic [GROUP_INDEX_W-1:0] group_index_t;

  // Routing outcome of the check and route stage
  typedef enum logic [2:0] {
    ROUTE_PORT = 3'd0,  // one egress port
    ROUTE_BROADCAST = 3'd1,  // every active downstream port
    ROUTE_CONFIG = 3'd2,  // local configuration unit
    ROUTE_MESSAGE = 3'd3,  // consumed by the message unit
    ROUTE_UNSUPPORTED = 3'd4,  // UR completion for non-posted, dropped and logged otherwise
    ROUTE_DROP = 3'd5  // discarded (malformed, bad end, port down)
  } route_kind_e;

  // INTx virtual wire operation carried with a posted request
  typedef enum logic [1:0] {
    INTX_NONE = 2'd0,
    INTX_ASSERT = 2'd1,
    INTX_DEASSERT = 2'd2,
    INTX_CLEAR = 2'd3  // port-down marker, clears every wire of its source port
  } intx_op_e;

  // Fields a switch-generated completion needs from its request
  typedef struct packed {
    logic [15:0] requester_id;
    logic [9:0]  tag;
    logic [2:0]  tc;
    logic [2:0]  attr;
    logic [6:0]  lower_address;
    logic [11:0] byte_count;
    logic        locked;         // answer to a Memory Read Lock, sent as CplLk
  } cpl_info_t;

  // Descriptor of one queued TLP
  typedef struct packed {
    hdr_index_t hdr_index;
    group_index_t group_index;
    route_kind_e route;
    port_t egress;
    tlp_class_e tlp_class;
    logic [10:0] payload_dw;
    logic digest;  // the last stored DW is the TLP Digest, not payload
    logic [5:0] rows;  // 1,024-bit crossbar rows, at least one
    logic relaxed_order;
    logic id_based_order;
    logic pass_posted;  // may pass earlier posted TLPs of its queue pair
    logic cut_through;  // requested before its good end
    logic convert_type0;  // Type 1 configuration request becomes Type 0 at the egress
    logic poisoned;
    logic synthesized;  // header built from cpl_info (CA answers, INTx clear markers)
    cpl_status_e synth_status;
    intx_op_e intx_op;
    logic [1:0] intx_pin;  // upstream wire after the source bridge's device-number swizzle
    cpl_info_t cpl_info;
  } desc_t;

  // Switch-generated completion queued for an egress (UR and CA answers)
  typedef struct packed {
    port_t egress;
    cpl_status_e status;
    logic [15:0] completer_id;
    cpl_info_t info;
  } cpl_gen_t;

  // Header of a completion without data that the switch sends for a request
  function automatic tlp_hdr_t switch_cpl_header(cpl_info_t info, cpl_status_e status,
                                                 logic [15:0] completer_id);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0][31:29] = FMT_3DW_NO_DATA;
    hdr[0][28:24] = info.locked ? TYPE_CPL_LOCKED : TYPE_CPL;
    hdr[0][23] = info.tag[9];
    hdr[0][22:20] = info.tc;
    hdr[0][19] = info.tag[8];
    hdr[0][18] = info.attr[2];
    hdr[0][13:12] = info.attr[1:0];
    hdr[1][31:16] = completer_id;
    hdr[1][15:13] = status;
    hdr[1][11:0] = info.byte_count;
    hdr[2][31:16] = info.requester_id;
    hdr[2][15:8] = info.tag[7:0];
    hdr[2][6:0] = info.lower_address;
    return hdr;
  endfunction

  // Switch-generated TLP with at most one data DW (configuration completions, messages, MSI)
  typedef struct packed {
    tlp_hdr_t hdr;
    logic [DW_BITS-1:0] data;
  } local_tlp_t;

  // Routing table entry of one virtual bridge
  typedef struct packed {
    logic [7:0] primary_bus;
    logic [7:0] secondary_bus;
    logic [7:0] subordinate_bus;
    logic [31:12] io_base;
    logic [31:12] io_limit;
    logic [31:20] memory_base;
    logic [31:20] memory_limit;
    logic [63:20] prefetch_base;
    logic [63:20] prefetch_limit;
    logic io_enable;  // Command: I/O Space Enable
    logic memory_enable;  // Command: Memory Space Enable
    logic bus_master_enable;  // Command: Bus Master Enable
    logic serr_enable;  // Command: SERR# Enable
    logic bridge_serr_enable;  // Bridge Control: SERR# Enable
    logic isa_enable;
    logic vga_enable;
    logic vga_16bit_decode;
    logic ari_forwarding;  // Device Control 2
    logic [2:0] max_payload_size;  // Device Control, values above 2 act as 512 bytes
  } route_bridge_t;

  typedef route_bridge_t [NUM_PORTS-1:0] route_table_t;

  // Per-port state the router needs beyond the bridges
  typedef struct packed {
    port_mask_t active;  // strapped and present
    port_mask_t down;  // port-down of each port
    logic [NUM_PORTS-1:0][NUM_PORTS-1:0] p2p_allow;  // [ingress][egress] peer-to-peer egress masks
    logic [NUM_PORTS-1:0][10:0] bandwidth;  // trained lanes times rate, see link_bandwidth
  } route_state_t;

  // Scheduler request from one requester to one egress
  typedef struct packed {
    logic valid;
    tlp_class_e tlp_class;
    logic [5:0] rows;
    logic [DATA_CREDIT_W-1:0] data_credits;
    intx_op_e intx_op;
    logic [1:0] intx_pin;  // after the source bridge's device-number swizzle
  } sched_req_t;

  // Booking granted to an egress
  typedef struct packed {
    logic valid;
    logic [3:0] requester;  // ingress port or LOCAL_REQUESTER
    tlp_class_e tlp_class;
    logic [5:0] rows;
    logic [DATA_CREDIT_W-1:0] data_credits;
    intx_op_e intx_op;
    logic [1:0] intx_pin;
  } sched_book_t;

  // Crossbar sideband, valid in a packet's first cycle
  typedef struct packed {
    tlp_hdr_t hdr;
    port_t source;
    logic [10:0] payload_dw;
    logic convert_type0;
    intx_op_e intx_op;
    logic [1:0] intx_pin;
  } xbar_side_t;

  // Take of one booking, raised by an ingress reader toward one crossbar output.
  // A take is a one-cycle request, and its accept returns registered in the
  // next cycle. The hold counts output cycles, so a cut-through packet from a
  // slower source counts at that source's row rate.
  localparam int unsigned TAKE_HOLD_W = 8;
  localparam int unsigned XBAR_PENDING_W = 10;
  typedef logic [XBAR_PENDING_W-1:0] xbar_pending_t;

  typedef struct packed {
    logic valid;
    port_t egress;
    logic [5:0] rows;
    logic [TAKE_HOLD_W-1:0] hold;  // saturates
    tlp_class_e tlp_class;
    logic [DATA_CREDIT_W-1:0] data_credits;
  } xbar_take_t;

  // Reader activity of one cycle, for the throughput tests' split
  typedef enum logic [2:0] {
    READER_IDLE = 3'd0,  // no booking and no release waiting
    READER_CROSSING = 3'd1,  // a row moved into the crossbar
    READER_RELEASING = 3'd2,  // a release step freed storage
    READER_WAIT_OUTPUT = 3'd3,  // work waiting on a take accept or a crossbar output
    READER_WAIT_INSIDE = 3'd4  // work waiting on the reader's own pipeline
  } reader_state_e;

  // Error events, one pulse per occurrence
  typedef struct packed {
    logic receiver_error;
    logic bad_tlp;
    logic bad_dllp;
    logic replay_rollover;
    logic replay_timeout;
    logic dl_protocol;
    logic surprise_down;
    logic fc_protocol;
    logic receiver_overflow;
    logic malformed;
    logic poisoned;
    logic unsupported;
    logic unexpected_completion;
    logic completer_abort;
    logic ecrc;
  } error_event_t;

  localparam int unsigned NUM_ERROR_KINDS = $bits(error_event_t);

  // Link errors of one beat by kind, since a beat can hold several of each
  localparam int unsigned ERROR_COUNT_W = 6;

  typedef logic [ERROR_COUNT_W-1:0] error_count_t;

  typedef struct packed {
    error_count_t receiver_error;
    error_count_t bad_tlp;
    error_count_t bad_dllp;
  } link_error_count_t;

  // Header log that goes with a TLP error of the ingress
  typedef struct packed {
    logic valid;
    tlp_hdr_t hdr;
  } header_log_t;

  // Traffic counter increments of one port and cycle
  typedef struct packed {
    logic [3:0] tlps;
    logic [5:0] dws;
  } count_event_t;

  // Memory banks, one set per quad, pooled to ports by the strap
  localparam int unsigned REPLAY_ROW_BITS = 256;
  localparam int unsigned REPLAY_ROWS = 256;
  localparam int unsigned REPLAY_ADDR_W = 8;
  localparam int unsigned RX_GRANULE_BITS = 128;
  localparam int unsigned RX_SUB_ROWS = 192;  // per sub-bank and quad
  localparam int unsigned RX_SUB_ADDR_W = 8;
  localparam int unsigned RX_GROUP_ROWS = 256;  // per quad
  localparam int unsigned RX_GROUP_ADDR_W = 8;
  localparam int unsigned RX_GROUP_BITS = 80;
  localparam int unsigned RX_HDR_BANKS = 8;
  localparam int unsigned RX_HDR_ROWS = 28;  // per header bank and quad
  localparam int unsigned RX_HDR_ADDR_W = 5;
  localparam int unsigned RX_HDR_BITS = 128;

  typedef struct packed {
    logic enable;
    logic write;
    logic [REPLAY_ADDR_W-1:0] addr;
    logic [REPLAY_ROW_BITS-1:0] data;
  } replay_mem_req_t;

  typedef struct packed {
    logic read;
    logic [RX_SUB_ADDR_W-1:0] read_addr;
    logic write;
    logic [RX_SUB_ADDR_W-1:0] write_addr;
    logic [RX_GRANULE_BITS-1:0] write_data;
  } rx_payload_mem_req_t;

  typedef struct packed {
    logic read;
    logic [RX_GROUP_ADDR_W-1:0] read_addr;
    logic write;
    logic [RX_GROUP_ADDR_W-1:0] write_addr;
    logic [RX_GROUP_BITS-1:0] write_data;
  } rx_group_mem_req_t;

  typedef struct packed {
    logic read;
    logic [RX_HDR_ADDR_W-1:0] read_addr;
    logic write;
    logic [RX_HDR_ADDR_W-1:0] write_addr;
    logic [RX_HDR_BITS-1:0] write_data;
  } rx_hdr_mem_req_t;

  // Requests and read data of one quad's receive banks
  typedef struct packed {
    rx_payload_mem_req_t [SUB_BANKS-1:0] payload;
    rx_group_mem_req_t group;
    rx_hdr_mem_req_t [RX_HDR_BANKS-1:0] hdr;
  } rx_mem_req_t;

  typedef struct packed {
    logic [SUB_BANKS-1:0][RX_GRANULE_BITS-1:0] payload;
    logic [RX_GROUP_BITS-1:0] group;
    logic [RX_HDR_BANKS-1:0][RX_HDR_BITS-1:0] hdr;
  } rx_mem_rsp_t;

  // Per-port bandwidth for the cut-through rule: lanes times rate in 0.5 GT/s units
  typedef logic [10:0] bandwidth_t;

  function automatic bandwidth_t link_bandwidth(link_width_t width, link_rate_t rate);
    logic [6:0] half_gtps;
    case (rate)
      3'd1: half_gtps = 7'd5;
      3'd2: half_gtps = 7'd10;
      3'd3: half_gtps = 7'd16;
      3'd4: half_gtps = 7'd32;
      default: half_gtps = 7'd64;
    endcase
    return bandwidth_t'(width) * bandwidth_t'(half_gtps);
  endfunction

  // Hot-plug slot state and events of one downstream port
  typedef struct packed {
    logic presence;
    logic presence_changed;
    logic attention_button_pressed;
    logic power_fault_detected;
    logic dll_state_changed;
  } slot_event_t;

  // Containment cause and status of one port
  typedef enum logic [1:0] {
    CONTAIN_CAUSE_NONE = 2'd0,
    CONTAIN_CAUSE_ERROR = 2'd1,
    CONTAIN_CAUSE_SURPRISE_DOWN = 2'd2,
    CONTAIN_CAUSE_SOFTWARE = 2'd3
  } contain_cause_e;

  typedef struct packed {
    logic triggered;
    contain_cause_e cause;
    logic quiet;  // down handling finished and every tracked request answered
  } contain_status_t;

endpackage
