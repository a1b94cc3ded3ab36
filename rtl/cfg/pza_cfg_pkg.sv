// Configuration unit definitions

package pza_cfg_pkg;

  import pza_pkg::*;

  // Register DW index, byte offset bits 11:2
  localparam int unsigned REG_INDEX_W = 10;
  typedef logic [REG_INDEX_W-1:0] reg_index_t;

  // Type 1 header
  localparam reg_index_t REG_ID = 10'h000;
  localparam reg_index_t REG_COMMAND = 10'h001;
  localparam reg_index_t REG_CLASS = 10'h002;
  localparam reg_index_t REG_HEADER_TYPE = 10'h003;
  localparam reg_index_t REG_BUS = 10'h006;
  localparam reg_index_t REG_IO = 10'h007;
  localparam reg_index_t REG_MEMORY = 10'h008;
  localparam reg_index_t REG_PREFETCH = 10'h009;
  localparam reg_index_t REG_PREFETCH_BASE_UPPER = 10'h00A;
  localparam reg_index_t REG_PREFETCH_LIMIT_UPPER = 10'h00B;
  localparam reg_index_t REG_IO_UPPER = 10'h00C;
  localparam reg_index_t REG_CAP_POINTER = 10'h00D;
  localparam reg_index_t REG_INTERRUPT = 10'h00F;

  // Power Management capability
  localparam reg_index_t REG_PM_CAP = 10'h010;
  localparam reg_index_t REG_PM_CONTROL = 10'h011;

  // PCI Express capability
  localparam reg_index_t REG_PCIE_CAP = 10'h012;
  localparam reg_index_t REG_DEVICE_CAP = 10'h013;
  localparam reg_index_t REG_DEVICE_CONTROL = 10'h014;
  localparam reg_index_t REG_LINK_CAP = 10'h015;
  localparam reg_index_t REG_LINK_CONTROL = 10'h016;
  localparam reg_index_t REG_SLOT_CAP = 10'h017;
  localparam reg_index_t REG_SLOT_CONTROL = 10'h018;
  localparam reg_index_t REG_DEVICE_CAP2 = 10'h01B;
  localparam reg_index_t REG_DEVICE_CONTROL2 = 10'h01C;
  localparam reg_index_t REG_LINK_CAP2 = 10'h01D;
  localparam reg_index_t REG_LINK_CONTROL2 = 10'h01E;

  // MSI capability
  localparam reg_index_t REG_MSI_CONTROL = 10'h021;
  localparam reg_index_t REG_MSI_ADDRESS = 10'h022;
  localparam reg_index_t REG_MSI_ADDRESS_UPPER = 10'h023;
  localparam reg_index_t REG_MSI_DATA = 10'h024;

  // Advanced Error Reporting extended capability
  localparam reg_index_t REG_AER_HEADER = 10'h040;
  localparam reg_index_t REG_UNCORRECTABLE_STATUS = 10'h041;
  localparam reg_index_t REG_UNCORRECTABLE_MASK = 10'h042;
  localparam reg_index_t REG_UNCORRECTABLE_SEVERITY = 10'h043;
  localparam reg_index_t REG_CORRECTABLE_STATUS = 10'h044;
  localparam reg_index_t REG_CORRECTABLE_MASK = 10'h045;
  localparam reg_index_t REG_AER_CONTROL = 10'h046;
  localparam reg_index_t REG_HEADER_LOG = 10'h047;  // four DWs

  // Capability pointers and IDs
  localparam logic [7:0] PM_OFFSET = 8'h40;
  localparam logic [7:0] PCIE_OFFSET = 8'h48;
  localparam logic [7:0] MSI_OFFSET = 8'h84;
  localparam logic [7:0] CAP_ID_PM = 8'h01;
  localparam logic [7:0] CAP_ID_MSI = 8'h05;
  localparam logic [7:0] CAP_ID_PCIE = 8'h10;
  localparam logic [15:0] EXT_CAP_ID_AER = 16'h0001;

  // Class code of a PCI-to-PCI bridge
  localparam logic [23:0] CLASS_BRIDGE = 24'h060400;

  // Slot power limit advertised on downstream ports (75 W, scale 1.0)
  localparam logic [7:0] SLOT_POWER_VALUE = 8'd75;
  localparam logic [1:0] SLOT_POWER_SCALE = 2'd0;

  // Register write of one DW, byte k of the register in bits 8k+7:8k
  typedef struct packed {
    logic valid;
    reg_index_t index;
    logic [3:0] byte_enable;
    logic [31:0] data;
  } reg_write_t;

  // Severity of a message the switch signals
  typedef struct packed {
    logic fatal;
    logic nonfatal;
    logic correctable;
  } err_signal_t;

  // AER status bits
  localparam int unsigned UE_DL_PROTOCOL = 4;
  localparam int unsigned UE_SURPRISE_DOWN = 5;
  localparam int unsigned UE_POISONED = 12;
  localparam int unsigned UE_FC_PROTOCOL = 13;
  localparam int unsigned UE_COMPLETER_ABORT = 15;
  localparam int unsigned UE_UNEXPECTED_COMPLETION = 16;
  localparam int unsigned UE_RECEIVER_OVERFLOW = 17;
  localparam int unsigned UE_MALFORMED = 18;
  localparam int unsigned UE_ECRC = 19;
  localparam int unsigned UE_UNSUPPORTED = 20;
  localparam int unsigned CE_RECEIVER_ERROR = 0;
  localparam int unsigned CE_BAD_TLP = 6;
  localparam int unsigned CE_BAD_DLLP = 7;
  localparam int unsigned CE_REPLAY_ROLLOVER = 8;
  localparam int unsigned CE_REPLAY_TIMEOUT = 12;
  localparam int unsigned CE_ADVISORY_NONFATAL = 13;

  // Swap the byte order of a DW between the wire and a register
  function automatic logic [31:0] swap_bytes(logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Expand byte enables to a bit mask
  function automatic logic [31:0] byte_mask(logic [3:0] byte_enable);
    return {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}};
  endfunction

  // Map error events onto AER status bits
  // Each function reads only the kinds of its own register.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] uncorrectable_bits(error_event_t events);
    logic [31:0] bits;
    bits = '0;
    bits[UE_DL_PROTOCOL] = events.dl_protocol;
    bits[UE_SURPRISE_DOWN] = events.surprise_down;
    bits[UE_POISONED] = events.poisoned;
    bits[UE_FC_PROTOCOL] = events.fc_protocol;
    bits[UE_COMPLETER_ABORT] = events.completer_abort;
    bits[UE_UNEXPECTED_COMPLETION] = events.unexpected_completion;
    bits[UE_RECEIVER_OVERFLOW] = events.receiver_overflow;
    bits[UE_MALFORMED] = events.malformed;
    bits[UE_ECRC] = events.ecrc;
    bits[UE_UNSUPPORTED] = events.unsupported;
    return bits;
  endfunction

  function automatic logic [31:0] correctable_bits(error_event_t events);
    logic [31:0] bits;
    bits = '0;
    bits[CE_RECEIVER_ERROR] = events.receiver_error;
    bits[CE_BAD_TLP] = events.bad_tlp;
    bits[CE_BAD_DLLP] = events.bad_dllp;
    bits[CE_REPLAY_ROLLOVER] = events.replay_rollover;
    bits[CE_REPLAY_TIMEOUT] = events.replay_timeout;
    return bits;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Routing ID of a bridge: bus, device, function
  function automatic logic [15:0] bridge_id_of(logic [7:0] bus, logic [4:0] device);
    return {bus, device, 3'd0};
  endfunction

  // Message header routed by the given subfield, without data unless told
  function automatic tlp_hdr_t message_hdr(logic [15:0] requester_id, logic [2:0] routing,
                                           logic [7:0] code, logic with_data);
    tlp_hdr_t hdr;
    hdr = '0;
    hdr[0][31:29] = with_data ? FMT_4DW_DATA : FMT_4DW_NO_DATA;
    hdr[0][28:24] = {2'b10, routing};
    hdr[0][9:0] = with_data ? 10'd1 : 10'd0;
    hdr[1][31:16] = requester_id;
    hdr[1][7:0] = code;
    return hdr;
  endfunction

endpackage
