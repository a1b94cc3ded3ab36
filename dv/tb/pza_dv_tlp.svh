// TLP and DLLP packing

typedef bit [31:0] dw_q_t[$];

// Classes of flow control
typedef enum int {
  FC_P   = 0,
  FC_NP  = 1,
  FC_CPL = 2
} fc_class_e;

function automatic string fc_name(fc_class_e fc_class);
  case (fc_class)
    FC_P: return "P";
    FC_NP: return "NP";
    default: return "CPL";
  endcase
endfunction

// Compute the PCIe LCRC over bytes, returned as the LCRC DW in transmission order
function automatic bit [31:0] lcrc_dw(bit [7:0] bytes[$]);
  bit [31:0] crc = 32'hFFFF_FFFF;
  foreach (bytes[i]) begin
    crc ^= {24'd0, bytes[i]};
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 32'hEDB8_8320) : (crc >> 1);
  end
  crc = ~crc;
  return {crc[7:0], crc[15:8], crc[23:16], crc[31:24]};
endfunction

// Compute the LCRC DW of a TLP with its sequence number
function automatic bit [31:0] tlp_lcrc(bit [11:0] seq, dw_q_t dws);
  bit [7:0] bytes[$];
  bytes.push_back({4'h0, seq[11:8]});
  bytes.push_back(seq[7:0]);
  foreach (dws[i]) begin
    bytes.push_back(dws[i][31:24]);
    bytes.push_back(dws[i][23:16]);
    bytes.push_back(dws[i][15:8]);
    bytes.push_back(dws[i][7:0]);
  end
  return lcrc_dw(bytes);
endfunction

// Compute the DLLP CRC DW (CRC-16 bytes in bits 31:16)
function automatic bit [31:0] dllp_crc_dw(bit [31:0] body);
  bit [15:0] crc = 16'hFFFF;
  for (int k = 3; k >= 0; k--) begin
    crc ^= {8'd0, body[8*k+:8]};
    for (int b = 0; b < 8; b++) crc = crc[0] ? ((crc >> 1) ^ 16'hD008) : (crc >> 1);
  end
  crc = ~crc;
  return {crc[7:0], crc[15:8], 16'd0};
endfunction

// DLLP bodies
function automatic bit [31:0] dllp_ack(bit [11:0] seq);
  return {8'h00, 12'd0, seq};
endfunction

function automatic bit [31:0] dllp_nak(bit [11:0] seq);
  return {8'h10, 12'd0, seq};
endfunction

// Flow control DLLP: kind 4/5/6 InitFC1, c/d/e InitFC2, 8/9/a UpdateFC (class from the low bits)
function automatic bit [31:0] dllp_fc(bit [3:0] kind, bit [7:0] hdr, bit [11:0] data,
                                      bit [1:0] hdr_scale = 0, bit [1:0] data_scale = 0);
  return {kind, 4'd0, hdr_scale, hdr, data_scale, data};
endfunction

function automatic bit [31:0] dllp_dlf(bit [22:0] support, bit ack);
  return {8'h02, ack, support};
endfunction

class pza_tlp;
  bit [2:0] fmt;
  bit [4:0] kind;
  bit [2:0] tc;
  bit [2:0] attr;
  bit th;
  bit td;
  bit ep;
  bit [1:0] at;
  bit [9:0] length;
  bit [15:0] requester_id;
  bit [9:0] tag;
  bit [3:0] first_be;
  bit [3:0] last_be;
  bit [63:0] address;
  bit [15:0] completer_id;
  bit [2:0] status;
  bit bcm;
  bit [11:0] byte_count;
  bit [6:0] lower_address;
  bit [7:0] msg_code;
  bit [31:0] payload[$];
  bit [31:0] digest;  // TLP Digest, present when td is set

  // Testbench bookkeeping
  static int unsigned next_uid = 1;
  int unsigned uid;
  int source_port;
  longint first_cycle;  // cycle its sequence DW went on the wire
  longint last_cycle;  // cycle its LCRC DW went on the wire
  int stream_gaps;  // gaps in its partner's stream while it was on the wire

  function new();
    uid = next_uid++;
  endfunction

  function bit has_data();
    return fmt[1];
  endfunction

  function bit is_4dw();
    return fmt[0];
  endfunction

  function bit is_mem();
    return kind == 5'b00000 || kind == 5'b00001;
  endfunction

  function bit is_io();
    return kind == 5'b00010;
  endfunction

  function bit is_cfg();
    return kind == 5'b00100 || kind == 5'b00101;
  endfunction

  function bit is_cpl();
    return kind == 5'b01010 || kind == 5'b01011;
  endfunction

  function bit is_msg();
    return kind[4:3] == 2'b10;
  endfunction

  function fc_class_e fc_class();
    if (is_cpl()) return FC_CPL;
    if (is_msg()) return FC_P;
    if (is_mem() && has_data()) return FC_P;
    return FC_NP;
  endfunction

  function bit is_posted();
    return fc_class() == FC_P;
  endfunction

  function int unsigned data_credits();
    return has_data() ? (payload.size() + 3) / 4 : 0;
  endfunction

  function int unsigned size_dw();
    return (is_4dw() ? 4 : 3) + (has_data() ? payload.size() : 0) + int'(td);
  endfunction

  // Pack header and payload, DW0 first, byte 0 in bits 31:24
  function dw_q_t pack();
    dw_q_t dws;
    bit [31:0] dw0;
    dw0 = {fmt, kind, tag[9], tc, tag[8], attr[2], 1'b0, th, td, ep, attr[1:0], at, length};
    dws.push_back(dw0);
    if (is_cpl()) begin
      dws.push_back({completer_id, status, bcm, byte_count});
      dws.push_back({requester_id, tag[7:0], 1'b0, lower_address});
    end else if (is_msg()) begin
      dws.push_back({requester_id, tag[7:0], msg_code});
      if (kind[2:0] == 3'b010) dws.push_back({completer_id, 16'd0});
      else dws.push_back(address[63:32]);
      dws.push_back(address[31:0]);
    end else if (is_cfg()) begin
      dws.push_back({requester_id, tag[7:0], last_be, first_be});
      dws.push_back({completer_id, 4'd0, address[11:2], 2'b00});
    end else begin
      dws.push_back({requester_id, tag[7:0], last_be, first_be});
      if (is_4dw()) dws.push_back(address[63:32]);
      dws.push_back({address[31:2], 2'b00});
    end
    if (has_data()) foreach (payload[i]) dws.push_back(payload[i]);
    if (td) dws.push_back(digest);
    return dws;
  endfunction

  // Unpack header fields and payload from DWs
  function void unpack(dw_q_t dws);
    bit [31:0] dw0 = dws[0];
    int hdr_dw;
    fmt = dw0[31:29];
    kind = dw0[28:24];
    tag = {dw0[23], dw0[19], 8'd0};
    tc = dw0[22:20];
    attr = {dw0[18], dw0[13:12]};
    th = dw0[16];
    td = dw0[15];
    ep = dw0[14];
    at = dw0[11:10];
    length = dw0[9:0];
    hdr_dw = fmt[0] ? 4 : 3;
    address = 0;
    completer_id = 0;
    if (is_cpl()) begin
      completer_id = dws[1][31:16];
      status = dws[1][15:13];
      bcm = dws[1][12];
      byte_count = dws[1][11:0];
      requester_id = dws[2][31:16];
      tag[7:0] = dws[2][15:8];
      lower_address = dws[2][6:0];
    end else begin
      requester_id = dws[1][31:16];
      tag[7:0] = dws[1][15:8];
      last_be = dws[1][7:4];
      first_be = dws[1][3:0];
      msg_code = dws[1][7:0];
      if (is_cfg()) begin
        completer_id = dws[2][31:16];
        address = {52'd0, dws[2][11:2], 2'b00};
      end else if (is_msg() && kind[2:0] == 3'b010) begin
        completer_id = dws[2][31:16];
        address = {32'd0, dws[3]};
      end else if (fmt[0]) address = {dws[2], dws[3][31:2], 2'b00};
      else address = {32'd0, dws[2][31:2], 2'b00};
    end
    payload.delete();
    digest = td ? dws[dws.size()-1] : 32'd0;
    if (fmt[1]) for (int i = hdr_dw; i < dws.size() - int'(td); i++) payload.push_back(dws[i]);
  endfunction

  function pza_tlp copy();
    pza_tlp other = new();
    other.unpack(pack());
    other.uid = uid;
    other.source_port = source_port;
    other.first_cycle = first_cycle;
    return other;
  endfunction

  // Key of a TLP's exact content
  function string key();
    dw_q_t dws = pack();
    string text = "";
    foreach (dws[i]) text = {text, $sformatf("%08x", dws[i])};
    return text;
  endfunction

  function string describe();
    string name;
    string space = "M";
    string direction = "Rd";
    if (is_io()) space = "IO";
    if (has_data()) direction = "Wr";
    if (is_cpl())
      name = $sformatf(
          "Cpl%s st=%0d req=%04x tag=%03x bc=%0d",
          has_data() ? "D" : " ",
          status,
          requester_id,
          tag,
          byte_count
      );
    else if (is_msg())
      name = $sformatf("Msg%s code=%02x route=%0d", has_data() ? "D" : "", msg_code, kind[2:0]);
    else if (is_cfg())
      name = $sformatf(
          "Cfg%s%0d %04x reg=%03x req=%04x tag=%03x",
          has_data() ? "Wr" : "Rd",
          kind[0],
          completer_id,
          address[11:2],
          requester_id,
          tag
      );
    else
      name = $sformatf(
          "%s%s%0d addr=%0h len=%0d req=%04x tag=%03x",
          space,
          direction,
          is_4dw() ? 64 : 32,
          address,
          length,
          requester_id,
          tag
      );
    return $sformatf("#%0d %s attr=%0d", uid, name, attr);
  endfunction

  // Constructors of common requests
  static function pza_tlp mem_write(bit [63:0] addr, bit [31:0] data[$], bit [15:0] requester,
                                    bit [2:0] attributes = 0);
    pza_tlp tlp = new();
    tlp.fmt = addr[63:32] != 0 ? 3'b011 : 3'b010;
    tlp.kind = 5'b00000;
    tlp.address = addr;
    tlp.length = 10'(data.size());
    tlp.first_be = 4'hF;
    tlp.last_be = data.size() > 1 ? 4'hF : 4'h0;
    tlp.requester_id = requester;
    tlp.attr = attributes;
    tlp.payload = data;
    return tlp;
  endfunction

  static function pza_tlp mem_read(bit [63:0] addr, int unsigned dws, bit [15:0] requester,
                                   bit [9:0] tag, bit [2:0] attributes = 0);
    pza_tlp tlp = new();
    tlp.fmt = addr[63:32] != 0 ? 3'b001 : 3'b000;
    tlp.kind = 5'b00000;
    tlp.address = addr;
    tlp.length = 10'(dws);
    tlp.first_be = 4'hF;
    tlp.last_be = dws > 1 ? 4'hF : 4'h0;
    tlp.requester_id = requester;
    tlp.tag = tag;
    tlp.attr = attributes;
    return tlp;
  endfunction

  static function pza_tlp cfg_request(bit write, bit type1, bit [15:0] target,
                                      bit [11:0] register_offset, bit [31:0] data,
                                      bit [3:0] byte_enable, bit [15:0] requester, bit [9:0] tag);
    pza_tlp tlp = new();
    tlp.fmt = write ? 3'b010 : 3'b000;
    tlp.kind = type1 ? 5'b00101 : 5'b00100;
    tlp.completer_id = target;
    tlp.address = {52'd0, register_offset[11:2], 2'b00};
    tlp.length = 1;
    tlp.first_be = byte_enable;
    tlp.requester_id = requester;
    tlp.tag = tag;
    if (write) tlp.payload.push_back(data);
    return tlp;
  endfunction

  static function pza_tlp completion(pza_tlp request, bit [15:0] completer, bit [2:0] cpl_status,
                                     bit [11:0] count, bit [6:0] lower, bit [31:0] data[$]);
    pza_tlp tlp = new();
    tlp.fmt = data.size() > 0 ? 3'b010 : 3'b000;
    tlp.kind = 5'b01010;
    tlp.tc = request.tc;
    tlp.attr = request.attr;
    tlp.requester_id = request.requester_id;
    tlp.tag = request.tag;
    tlp.completer_id = completer;
    tlp.status = cpl_status;
    tlp.byte_count = count;
    tlp.lower_address = lower;
    tlp.length = 10'(data.size());
    tlp.payload = data;
    return tlp;
  endfunction

  static function pza_tlp message(bit [2:0] routing, bit [7:0] code, bit [15:0] requester,
                                  bit [31:0] data[$]);
    pza_tlp tlp = new();
    tlp.fmt = data.size() > 0 ? 3'b011 : 3'b001;
    tlp.kind = {2'b10, routing};
    tlp.msg_code = code;
    tlp.requester_id = requester;
    tlp.length = 10'(data.size());
    tlp.payload = data;
    return tlp;
  endfunction
endclass
