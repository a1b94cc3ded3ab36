// Configuration space reference model

class pza_cfg_model;

  // Message the switch sends upstream
  typedef struct {
    bit [15:0] requester;
    bit [7:0]  code;
  } message_t;

  // Field masks of one register DW
  typedef struct {
    bit [31:0] reset;
    bit [31:0] write;
    bit [31:0] clear;
    bit sticky;
  } field_t;

  bit [15:0] vendor_id;
  bit [15:0] device_id;
  bit [7:0] revision_id;
  pza_pkg::lane_mode_e mode;
  bit [31:0] regs[9][int];
  bit [7:0] captured_bus;

  // Live inputs the registers reflect
  bit [2:0] link_rate[9];
  bit [4:0] link_width[9];
  bit link_active[9];
  bit presence[9];
  bit intx_pending[9];
  bit [7:0] power_limit_value;
  message_t message_expect[$];
  bit [1:0] power_limit_scale;

  function new(bit [15:0] vendor, bit [15:0] device, bit [7:0] revision);
    vendor_id   = vendor;
    device_id   = device;
    revision_id = revision;
  endfunction

  function bit active(int port);
    case (mode)
      pza_pkg::LANE_MODE_X16: return port <= 2;
      pza_pkg::LANE_MODE_X8: return port <= 4;
      default: return port <= 8;
    endcase
  endfunction

  function int max_width(int port);
    if (port == 0) return 16;
    case (mode)
      pza_pkg::LANE_MODE_X16: return 16;
      pza_pkg::LANE_MODE_X8: return 8;
      default: return 4;
    endcase
  endfunction

  // Field table of the specification, by byte offset
  function field_t field(int port, int offset);
    bit up = (port == 0);
    field_t f = '{reset: 0, write: 0, clear: 0, sticky: 0};
    case (offset)
      'h000: f.reset = {device_id, vendor_id};
      'h004: begin
        f.reset = 32'h0010_0000;
        f.write = 32'h0000_0547;
        f.clear = 32'hF900_0000;
      end
      'h008: f.reset = {24'h060400, revision_id};
      'h00C: begin
        f.reset = 32'h0001_0000;
        f.write = 32'h0000_00FF;
      end
      'h018: f.write = 32'h00FF_FFFF;
      'h01C: begin
        f.reset = 32'h0000_0101;
        f.write = 32'h0000_F0F0;
        f.clear = 32'hF900_0000;
      end
      'h020: f.write = 32'hFFF0_FFF0;
      'h024: begin
        f.reset = 32'h0001_0001;
        f.write = 32'hFFF0_FFF0;
      end
      'h028, 'h02C, 'h030: f.write = 32'hFFFF_FFFF;
      'h034: f.reset = 32'h0000_0040;
      'h03C: begin
        f.reset = up ? 32'h0 : 32'h0000_0100;
        f.write = 32'h0043_00FF;
      end
      'h040: f.reset = 32'h0003_4801;
      'h044: f.reset = 32'h0000_0008;
      'h048: f.reset = up ? 32'h0052_8410 : 32'h0162_8410;
      'h04C: f.reset = 32'h0000_8022;
      'h050: begin
        f.reset = 32'h0000_2810;
        f.write = 32'h0000_79FF;
        f.clear = 32'h000F_0000;
      end
      'h054: f.reset = {8'(port), 1'b0, 1'b1, 1'b0, !up, !up, 9'h0, 6'(max_width(port)), 4'd5};
      'h058: f.write = up ? 32'h0000_00C3 : 32'h0000_00D3;
      'h05C: f.reset = up ? 32'h0 : {13'(port), 1'b1, 1'b0, 2'd0, 8'd75, 7'h5B};
      'h060: begin
        f.reset = up ? 32'h0 : 32'h0000_03C0;
        f.write = up ? 32'h0 : 32'h0000_17EB;
        f.clear = up ? 32'h0 : 32'h010B_0000;
      end
      'h06C: f.reset = up ? 32'h0011_0000 : 32'h0011_0020;
      'h070: f.write = up ? 32'h0 : 32'h0000_0020;
      'h074: f.reset = 32'h0000_003E;
      'h078: begin
        f.reset = 32'h0000_0005;
        f.write = 32'h0000_003F;
      end
      'h084: begin
        f.reset = 32'h0080_0005;
        f.write = 32'h0071_0000;
      end
      'h088: f.write = 32'hFFFF_FFFC;
      'h08C: f.write = 32'hFFFF_FFFF;
      'h090: f.write = 32'h0000_FFFF;
      'h100: f.reset = 32'h0002_0001;
      'h104: begin
        f.clear  = up ? 32'h0017_B010 : 32'h0017_B030;
        f.sticky = 1;
      end
      'h108: begin
        f.write  = up ? 32'h0457_B010 : 32'h0457_B030;
        f.reset  = 32'h0440_0000;
        f.sticky = 1;
      end
      'h10C: begin
        f.write  = up ? 32'h0457_B010 : 32'h0457_B030;
        f.reset  = up ? 32'h0046_2010 : 32'h0046_2030;
        f.sticky = 1;
      end
      'h110: begin
        f.clear  = 32'h0000_31C1;
        f.sticky = 1;
      end
      'h114: begin
        f.write  = 32'h0000_F1C1;
        f.reset  = 32'h0000_E000;
        f.sticky = 1;
      end
      'h118, 'h11C, 'h120, 'h124, 'h128: f.sticky = 1;
      default: ;
    endcase
    return f;
  endfunction

  // Return registers to their reset values
  function void reset_bridge(int port, bit keep_sticky);
    for (int offset = 0; offset < 'h130; offset += 4) begin
      field_t f = field(port, offset);
      if (!(keep_sticky && f.sticky)) regs[port][offset] = f.reset;
    end
  endfunction

  function void power_on(pza_pkg::lane_mode_e lane_mode);
    mode = lane_mode;
    captured_bus = 0;
    power_limit_value = 0;
    power_limit_scale = 0;
    for (int port = 0; port < 9; port++) begin
      reset_bridge(port, 0);
      link_rate[port] = 0;
      link_width[port] = 0;
      link_active[port] = 0;
      presence[port] = 0;
      intx_pending[port] = 0;
    end
  endfunction

  // Hot reset or DL_Down of the upstream port
  function void upstream_reset();
    captured_bus = 0;
    power_limit_value = 0;
    power_limit_scale = 0;
    for (int port = 0; port < 9; port++) reset_bridge(port, 1);
  endfunction

  function bit [31:0] stored(int port, int offset);
    return regs[port].exists(offset) ? regs[port][offset] : 32'h0;
  endfunction

  // Register value as software reads it
  function bit [31:0] read(int port, int offset);
    bit [31:0] value = stored(port, offset);
    if (offset == 'h004) value[19] = intx_pending[port];
    if (offset == 'h04C && port == 0) value[27:18] = {power_limit_scale, power_limit_value};
    if (offset == 'h058) begin
      value[19:16] = {1'b0, link_rate[port]};
      value[25:20] = {1'b0, link_width[port]};
      value[29] = port != 0 && link_active[port];
    end
    if (offset == 'h060 && port != 0) value[22] = presence[port];
    return value;
  endfunction

  function bit [31:0] byte_mask(bit [3:0] byte_enable);
    return {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}}, {8{byte_enable[0]}}};
  endfunction

  // Apply a configuration write
  function void write(int port, int offset, bit [31:0] data, bit [3:0] byte_enable);
    field_t f = field(port, offset);
    bit [31:0] mask = byte_mask(byte_enable);
    bit [31:0] value = stored(port, offset);
    if (offset == 'h044) begin
      if (byte_enable[0] && (data[1:0] == 0 || data[1:0] == 3)) value[1:0] = data[1:0];
      regs[port][offset] = value;
      return;
    end
    value = (value & ~(f.write & mask)) | (data & f.write & mask);
    value = value & ~(data & f.clear & mask);
    regs[port][offset] = value;
  endfunction

  // Set status bits from a hardware event
  function void set_bits(int port, int offset, bit [31:0] bits);
    regs[port][offset] = stored(port, offset) | (bits & field(port, offset).clear);
  endfunction

  function bit [15:0] bridge_id(int port);
    if (port == 0) return {captured_bus, 8'h00};
    return {stored(0, 'h018) [15:8], 5'(port - 1), 3'b000};
  endfunction

  function bit d3hot(int port);
    return stored(port, 'h044) [1:0] == 3;
  endfunction

  // Routing fields the bridge exports
  function pza_pkg::route_bridge_t route(int port);
    pza_pkg::route_bridge_t entry = '0;
    bit [31:0] bus = stored(port, 'h018);
    bit [31:0] io = stored(port, 'h01C);
    bit [31:0] io_upper = stored(port, 'h030);
    bit [31:0] memory = stored(port, 'h020);
    bit [31:0] prefetch = stored(port, 'h024);
    bit [31:0] command = stored(port, 'h004);
    bit [31:0] control = stored(port, 'h03C);
    entry.primary_bus = bus[7:0];
    entry.secondary_bus = bus[15:8];
    entry.subordinate_bus = bus[23:16];
    entry.io_base = {io_upper[15:0], io[7:4]};
    entry.io_limit = {io_upper[31:16], io[15:12]};
    entry.memory_base = memory[15:4];
    entry.memory_limit = memory[31:20];
    entry.prefetch_base = {stored(port, 'h028), prefetch[15:4]};
    entry.prefetch_limit = {stored(port, 'h02C), prefetch[31:20]};
    entry.io_enable = command[0] && !d3hot(port);
    entry.memory_enable = command[1] && !d3hot(port);
    entry.bus_master_enable = command[2] && !d3hot(port);
    entry.serr_enable = command[8];
    entry.bridge_serr_enable = control[17];
    entry.ari_forwarding = stored(port, 'h070) [5];
    entry.max_payload_size = stored(port, 'h050) [7:5];
    return entry;
  endfunction

  // Log an error of a port and queue the messages it signals
  function void error(int port, bit [31:0] uncorrectable, bit [31:0] correctable,
                      pza_pkg::tlp_hdr_t hdr, bit hdr_valid, bit non_posted);
    bit [31:0] mask = stored(port, 'h108);
    bit [31:0] severity = stored(port, 'h10C);
    bit [31:0] control = stored(port, 'h050);
    bit serr = stored(port, 'h004) [8];
    bit [4:0] first = stored(port, 'h118) [4:0];
    bit first_valid = stored(port, 'h104) [first];
    bit [31:0] advisory;
    bit [31:0] plain;
    bit [31:0] unmasked;
    bit [31:0] reportable;
    bit send_fatal;
    bit send_nonfatal;
    bit send_correctable;

    // Advisory cases of non-fatal severity
    uncorrectable &= field(port, 'h104).clear;
    advisory = uncorrectable & ~severity & (32'h0001_9000 | (non_posted ? 32'h0010_0000 : 32'h0));
    plain = uncorrectable & ~advisory;
    unmasked = uncorrectable & ~mask;
    if (advisory != 0) correctable[13] = 1'b1;
    correctable &= field(port, 'h110).clear;

    // Device Status, then status registers, then the log
    if (correctable != 0) set_bits(port, 'h050, 32'h0001_0000);
    if ((plain & ~severity) != 0) set_bits(port, 'h050, 32'h0002_0000);
    if ((plain & severity) != 0) set_bits(port, 'h050, 32'h0004_0000);
    if (uncorrectable[20]) set_bits(port, 'h050, 32'h0008_0000);
    set_bits(port, 'h104, uncorrectable);
    set_bits(port, 'h110, correctable);
    if (uncorrectable[15] && port != 0) set_bits(port, 'h004, 32'h0800_0000);
    if (uncorrectable[12]) begin
      if (port == 0) set_bits(port, 'h004, 32'h8000_0000);
      else set_bits(port, 'h01C, 32'h8000_0000);
    end
    if (unmasked != 0 && !first_valid) begin
      for (int index = 31; index >= 0; index--) if (unmasked[index]) first = 5'(index);
      regs[port]['h118] = 32'(first);
      for (int dw = 0; dw < 4; dw++) begin
        regs[port]['h11C+4*dw] = hdr_valid ? {hdr[dw][7:0], hdr[dw][15:8], hdr[dw][23:16],
                                              hdr[dw][31:24]} : 32'h0;
      end
    end

    // Messages under the enables
    reportable = plain & ~mask & ~(control[3] ? 32'h0 : 32'h0010_0000);
    send_fatal = (reportable & severity) != 0 && (control[2] || serr);
    send_nonfatal = (reportable & ~severity) != 0 && (control[1] || serr);
    send_correctable = (correctable & ~stored(port, 'h114)) != 0 && control[0];
    if (send_fatal || send_nonfatal) begin
      if (serr) set_bits(port, 'h004, 32'h4000_0000);
      if (port != 0) set_bits(0, 'h01C, 32'h4000_0000);
    end
    if (port == 0 || stored(0, 'h03C) [17]) begin
      if (send_fatal) message_expect.push_back('{requester: bridge_id(port), code: 8'h33});
      if (send_nonfatal) message_expect.push_back('{requester: bridge_id(port), code: 8'h31});
      if (send_correctable) message_expect.push_back('{requester: bridge_id(port), code: 8'h30});
    end
  endfunction

  // A poisoned request sent on the link of a port sets Master Data Parity Error
  // under the Parity Error Response enable of that side
  function void poisoned_request_sent(int port);
    if (port == 0) begin
      if (stored(0, 'h004) [6]) set_bits(0, 'h004, 32'h0100_0000);
    end else if (stored(port, 'h03C) [16]) begin
      set_bits(port, 'h01C, 32'h0100_0000);
    end
  endfunction

  // Target of a configuration request, -1 for Unsupported Request
  function int target(bit type1, bit [7:0] bus, bit [4:0] device, bit [2:0] function_number);
    if (!type1) return (function_number == 0) ? 0 : -1;
    if (bus != stored(0, 'h018) [15:8]) return -1;
    if (function_number != 0 || device > 7) return -1;
    if (!active(device + 1)) return -1;
    return device + 1;
  endfunction

endclass
