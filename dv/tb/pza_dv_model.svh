// Routing, ordering and configuration model

typedef enum int {
  OUT_PORT,  // forwarded to one egress
  OUT_BROADCAST,  // forwarded to every active downstream port
  OUT_ANSWER,  // answered by the switch toward the ingress
  OUT_CONSUMED,  // taken by the switch without an answer
  OUT_DROPPED  // discarded (posted UR, unexpected completion)
} outcome_e;

// Error kinds, by their bit in the counters and CONTAIN_MASK
localparam int ERROR_COMPLETER_ABORT = 1;
localparam int ERROR_UNEXPECTED_COMPLETION = 2;
localparam int ERROR_UNSUPPORTED_REQUEST = 3;
localparam int ERROR_POISONED_TLP = 4;
localparam int ERROR_MALFORMED_TLP = 5;
localparam int ERROR_BAD_TLP = 13;

class pza_route;
  outcome_e outcome;
  int error_kind = -1;  // error the ingress detects, -1 for none
  int egress = -1;
  pza_tlp forwarded;  // content expected at the egress
  pza_tlp answer;  // switch-generated completion
  bit [31:0] answer_unknown;  // data bits of the answer not predicted
  bit [15:0] answering_bridge_id;
  string reason;
endclass

// INTx virtual wires of the upstream port
class pza_intx_wires;
  bit [3:0] device_pins[9];  // Assert_INTx state each downstream device has sent
  bit bridge_pin[9];  // INTA of each downstream bridge itself
  bit [3:0] root_wires;  // wire state the root has been sent
  int source_changes[4];  // source events on each wire since the last settle
  int messages[4];  // Assert_INTx and Deassert_INTx seen by the root since then

  static function int wire_of(int p, int pin);
    return (pin + p - 1) % 4;
  endfunction

  static function string wire_name(int wire_index);
    string names[4] = '{"INTA", "INTB", "INTC", "INTD"};
    return names[wire_index];
  endfunction

  static function bit is_intx(pza_tlp tlp);
    return tlp.is_msg() && tlp.kind[2:0] == 3'b100 && tlp.msg_code >= 8'h20 &&
        tlp.msg_code <= 8'h27;
  endfunction

  // OR of every source on each wire
  function bit [3:0] wires();
    bit [3:0] state = 0;
    for (int p = 1; p < 9; p++) begin
      for (int pin = 0; pin < 4; pin++) if (device_pins[p][pin]) state[wire_of(p, pin)] = 1;
      if (bridge_pin[p]) state[wire_of(p, 0)] = 1;
    end
    return state;
  endfunction

  // Record an Assert_INTx or Deassert_INTx that device p put on its link
  function void device_message(int p, pza_tlp tlp);
    int pin = int'(tlp.msg_code[1:0]);
    bit level = !tlp.msg_code[2];
    if (device_pins[p][pin] == level) return;
    device_pins[p][pin] = level;
    source_changes[wire_of(p, pin)]++;
  endfunction

  function void bridge_level(int p, bit level);
    if (bridge_pin[p] == level) return;
    bridge_pin[p] = level;
    source_changes[wire_of(p, 0)]++;
  endfunction

  // The clear marker of a port that went down lowers every pin its device held
  function void port_down(int p);
    for (int pin = 0; pin < 4; pin++) if (device_pins[p][pin]) source_changes[wire_of(p, pin)]++;
    device_pins[p] = 0;
  endfunction

  // An upstream hot reset or DL_Down clears every source and sends nothing
  function void upstream_reset();
    device_pins = '{default: 0};
    bridge_pin = '{default: 0};
    root_wires = 0;
    source_changes = '{default: 0};
    messages = '{default: 0};
  endfunction

  // Check one INTx message the root received; an empty string means it is legal
  function string root_message(pza_tlp tlp);
    int wire_index = int'(tlp.msg_code[1:0]);
    bit level = !tlp.msg_code[2];
    messages[wire_index]++;
    if (root_wires[wire_index] == level)
      return $sformatf(
          "%s repeats the state %0b of %s", tlp.describe(), level, wire_name(wire_index)
      );
    root_wires[wire_index] = level;
    if (messages[wire_index] > source_changes[wire_index])
      return $sformatf(
          "%0d messages on %s for %0d changes of its sources",
          messages[wire_index],
          wire_name(
              wire_index
          ),
          source_changes[wire_index]
      );
    return "";
  endfunction

  // Once the switch is quiet the root's wires must show the OR of the sources
  function string settle();
    string text = "";
    if (root_wires != wires())
      text = $sformatf("root wires INTD to INTA %04b, OR of the sources %04b", root_wires, wires());
    source_changes = '{default: 0};
    messages = '{default: 0};
    return text;
  endfunction
endclass

class pza_ref_model;
  int lane_mode;
  int vendor_id;
  int device_id;
  int revision_id;
  bit ids_known;
  pza_bridge_cfg bridge[9];
  bit [7:0] captured_bus;
  bit [8:0] p2p_mask[9];
  bit [8:0] port_down;
  bit [7:0] power_limit_value;  // last Set_Slot_Power_Limit captured from the root
  bit [1:0] power_limit_scale;
  bit power_limit_captured;
  int trained_lanes[9];  // 0 is the strap width
  int trained_rate[9];  // rate code of phy_link_rate, 0 is 32 GT/s
  pza_intx_wires intx;

  // Identity registers take the parameter defaults of pza_top unless the build overrides them
  function new(int mode);
    lane_mode   = mode > 2 ? 2 : mode;
    vendor_id   = 'h1F5A;
    device_id   = 'h0E48;
    revision_id = 'h01;
    ids_known   = 1;
    void'($value$plusargs("vendor_id=%h", vendor_id));
    void'($value$plusargs("device_id=%h", device_id));
    void'($value$plusargs("revision_id=%h", revision_id));
    if ($test$plusargs("ids_unknown")) ids_known = 0;
    reset();
  endfunction

  function void reset();
    for (int p = 0; p < 9; p++) begin
      bridge[p] = new(p, p == 0 ? 16 : port_width(p), vendor_id, device_id, revision_id);
      if (!ids_known) begin
        bridge[p].unknown[0] = 32'hFFFF_FFFF;
        bridge[p].unknown[2][7:0] = 8'hFF;
      end
      p2p_mask[p] = 9'h1FF;
    end
    captured_bus = 0;
    port_down = 0;
    power_limit_value = 0;
    power_limit_scale = 0;
    power_limit_captured = 0;
    intx = new();
  endfunction

  function int port_width(int p);
    if (p == 0) return 16;
    return lane_mode == 0 ? 16 : lane_mode == 1 ? 8 : 4;
  endfunction

  function int link_lanes(int p);
    return trained_lanes[p] == 0 ? port_width(p) : trained_lanes[p];
  endfunction

  // Lane rate in units of 0.5 GT/s
  function int lane_rate(int p);
    case (trained_rate[p])
      1: return 5;
      2: return 10;
      3: return 16;
      4: return 32;
      default: return 64;
    endcase
  endfunction

  function bit cuts_through(int ingress, int egress);
    return link_lanes(ingress) * lane_rate(ingress) >= link_lanes(egress) * lane_rate(egress);
  endfunction

  function bit active(int p);
    if (p == 0) return 1;
    if (lane_mode == 0) return p <= 2;
    if (lane_mode == 1) return p <= 4;
    return p <= 8;
  endfunction

  function int num_active();
    return lane_mode == 0 ? 3 : lane_mode == 1 ? 5 : 9;
  endfunction

  function bit [15:0] bridge_id(int p);
    if (p == 0) return {captured_bus, 5'd0, 3'd0};
    return {bridge[0].secondary_bus(), 5'(p - 1), 3'd0};
  endfunction

  // Downstream bridge whose bus range claims a bus, lowest port first
  function int downstream_for_bus(bit [7:0] bus);
    for (int p = 1; p < 9; p++) if (active(p) && bridge[p].claims_bus(bus)) return p;
    return -1;
  endfunction

  // Downstream bridge that claims an address, lowest port first; enables do not affect the claim
  function int downstream_claim(pza_tlp tlp);
    for (int p = 1; p < 9; p++) if (active(p) && claims_address(p, tlp)) return p;
    return -1;
  endfunction

  function bit claims_address(int p, pza_tlp tlp);
    return tlp.is_io() ? bridge[p].in_io_window(tlp.address) :
        bridge[p].in_memory_window(tlp.address);
  endfunction

  // Command enable for a request going downstream through bridge p
  function bit downstream_enable(int p, pza_tlp tlp);
    if (tlp.is_msg()) return 1;
    return tlp.is_io() ? bridge[p].io_enable() : bridge[p].memory_enable();
  endfunction

  // Switch completion without data: Byte Count 4 and Lower Address 0, except for a memory read
  function pza_tlp make_answer(pza_tlp request, int bridge_port, bit [2:0] status);
    pza_tlp answer;
    bit [11:0] count = 12'd4;
    bit [6:0] lower = 7'd0;
    if (request.is_mem()) begin
      count = 12'(request_bytes(request));
      lower = {request.address[6:2], first_byte_offset(request.first_be)};
    end
    answer = pza_tlp::completion(request, bridge_id(bridge_port), status, count, lower, '{});
    if (request.kind == 5'b00001) answer.kind = 5'b01011;
    return answer;
  endfunction

  static function bit [1:0] first_byte_offset(bit [3:0] byte_enable);
    if (byte_enable[0]) return 0;
    if (byte_enable[1]) return 1;
    if (byte_enable[2]) return 2;
    return byte_enable[3] ? 3 : 0;
  endfunction

  // Bytes a memory read asks for, from its Length and byte enables
  static function int request_bytes(pza_tlp request);
    int length = request.length == 0 ? 1024 : int'(request.length);
    bit [3:0] last = length == 1 ? request.first_be : request.last_be;
    int tail = last[3] ? 0 : last[2] ? 1 : last[1] ? 2 : last[0] ? 3 : 0;
    if (length == 1 && request.first_be == 0) return 1;
    return 4 * length - int'(first_byte_offset(request.first_be)) - tail;
  endfunction

  function pza_route unsupported(int ingress, pza_tlp tlp, string why);
    pza_route route = new();
    route.reason = why;
    route.error_kind = tlp.is_cpl() ? ERROR_UNEXPECTED_COMPLETION : ERROR_UNSUPPORTED_REQUEST;
    if (tlp.is_posted() || tlp.is_cpl()) begin
      route.outcome = OUT_DROPPED;
      return route;
    end
    route.outcome = OUT_ANSWER;
    route.answer = make_answer(tlp, ingress, 3'b001);
    route.answering_bridge_id = route.answer.completer_id;
    return route;
  endfunction

  function pza_route forward(int egress, pza_tlp tlp, string why);
    pza_route route = new();
    route.outcome = OUT_PORT;
    route.egress = egress;
    route.forwarded = tlp.copy();
    route.reason = why;
    return route;
  endfunction

  // Route one TLP received on a port, applying configuration writes
  function pza_route route(int ingress, pza_tlp tlp);
    string malformed = malformed_reason(ingress, tlp);
    if (malformed != "") return malformed_drop(malformed);
    if (tlp.is_cfg()) return route_cfg(ingress, tlp);
    if (tlp.is_cpl()) return route_cpl(ingress, tlp);
    if (tlp.is_msg()) return route_msg(ingress, tlp);
    if (tlp.is_mem() || tlp.is_io()) return route_address(ingress, tlp);
    if (tlp.kind >= 5'b01100 && tlp.kind <= 5'b01110)
      return unsupported(ingress, tlp, "locked or atomic request");
    return unsupported(ingress, tlp, "unsupported type");
  endfunction

  // Header checks of the ingress that the testbench can provoke
  function string malformed_reason(int ingress, pza_tlp tlp);
    int payload_bytes = tlp.has_data() ? 4 * tlp.payload.size() : 0;
    if (tlp.fmt == 3'b100) return "TLP prefix";
    if (payload_bytes > bridge[ingress].max_payload_bytes())
      return "payload above Max_Payload_Size";
    if (tlp.is_mem() && !tlp.is_msg() && int'(tlp.address[11:0]) + 4 * (tlp.length == 0 ? 1024 : int'(tlp.length)) > 4096)
      return "crosses a 4 KiB boundary";
    if ((tlp.is_io() || tlp.is_cfg()) && (tlp.length != 1 || tlp.tc != 0 || tlp.attr != 0))
      return "I/O or configuration request with Length, TC or Attr out of range";
    if (tlp.is_msg() && tlp.tc != 0 && tc_zero_message(tlp.msg_code))
      return "INTx, power management, error, Set_Slot_Power_Limit or Unlock message with TC other than 0";
    return "";
  endfunction

  // Messages that PCI Express Base Specification, Revision 5.0, Section 2.2.8 limits to TC 0
  static function bit tc_zero_message(bit [7:0] code);
    return code == 8'h00 || code == 8'h14 || code == 8'h18 || code == 8'h19 || code == 8'h1B ||
        code == 8'h30 || code == 8'h31 || code == 8'h33 || code == 8'h50 ||
        (code >= 8'h20 && code <= 8'h27);
  endfunction

  function pza_route route_cfg(int ingress, pza_tlp tlp);
    bit [7:0] bus = tlp.completer_id[15:8];
    bit [4:0] device = tlp.completer_id[7:3];
    bit [2:0] function_number = tlp.completer_id[2:0];
    int target;
    if (ingress != 0)
      return unsupported(ingress, tlp, "configuration request on a downstream port");
    if (tlp.kind == 5'b00100) begin
      if (function_number != 0)
        return unsupported(ingress, tlp, "Type 0 to a function other than 0");
      return access (0, tlp, 1);
    end
    if (!(bus >= bridge[0].secondary_bus() && bus <= bridge[0].subordinate_bus()))
      return unsupported(ingress, tlp, "bus outside the upstream range");
    if (bus == bridge[0].secondary_bus()) begin
      target = int'(device) + 1;
      if (function_number != 0 || target > 8 || !active(target))
        return unsupported(ingress, tlp, "no bridge at that device");
      return access (target, tlp, 0);
    end
    target = downstream_for_bus(bus);
    if (target < 0) return unsupported(ingress, tlp, "bus claimed by no downstream bridge");
    if (bus == bridge[target].secondary_bus()) begin
      pza_route route;
      if (device != 0 && !bridge[target].ari_forwarding())
        return unsupported(ingress, tlp, "device number rule");
      route = to_port(ingress, target, tlp, "Type 1 converted to Type 0");
      if (route.outcome == OUT_PORT) route.forwarded.kind = 5'b00100;
      return route;
    end
    return to_port(ingress, target, tlp, "Type 1 forwarded");
  endfunction

  // Register access in a bridge, answered with its own ID
  function pza_route access (int target, pza_tlp tlp, bit capture);
    pza_route route = new();
    bit [31:0] data[$];
    int dw = int'(tlp.address[11:2]);
    bit [31:0] bytes = {
      {8{tlp.first_be[3]}}, {8{tlp.first_be[2]}}, {8{tlp.first_be[1]}}, {8{tlp.first_be[0]}}
    };
    route.outcome = OUT_ANSWER;
    route.reason  = $sformatf("register %03x of bridge %0d", dw * 4, target);
    if (tlp.has_data()) begin
      if (capture) captured_bus = tlp.completer_id[15:8];
      bridge[target].write(dw, byte_swap(tlp.payload[0]), tlp.first_be);
      apply_side_effects(target);
    end else begin
      data.push_back(byte_swap(bridge[target].read(dw) & bytes));
      route.answer_unknown = byte_swap(bridge[target].unknown[dw] & bytes);
    end
    route.answer = pza_tlp::completion(tlp, bridge_id(target), 3'b000, 12'd4, 7'd0, data);
    route.answering_bridge_id = bridge_id(target);
    return route;
  endfunction

  function void apply_side_effects(int target);
    for (int p = 1; p < 9; p++)
    port_down[p] = active(p) && (bridge[p].secondary_bus_reset() || bridge[p].link_disable()) ?
        1'b1 : port_down[p];
  endfunction

  // Configuration data travels little-endian in the payload DW
  static function bit [31:0] byte_swap(bit [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Completions and ID-routed messages by target bus
  function pza_route route_by_id(int ingress, pza_tlp tlp, bit [7:0] bus);
    bit message = tlp.is_msg();
    int target = downstream_for_bus(bus);
    if (ingress == 0) begin
      if (target > 0 && bridge[0].claims_bus(bus))
        return to_port(ingress, target, tlp, "by ID downstream");
      if (message && bus == bridge[0].secondary_bus())
        return consumed("message to the internal bus");
      return unsupported(
          ingress, tlp, message ? "message by ID claimed by nobody" : "unexpected completion"
      );
    end
    if (target == ingress) return unsupported(ingress, tlp, "by ID back to its own port");
    if (target > 0) begin
      if (message && !p2p_mask[ingress][target])
        return unsupported(ingress, tlp, "peer-to-peer mask");
      return to_port(ingress, target, tlp, "by ID to a peer");
    end
    if (bus == bridge[0].secondary_bus()) begin
      if (message) return consumed("message to the internal bus");
      return unsupported(ingress, tlp, "completion to the internal bus");
    end
    if (bridge[0].claims_bus(bus))
      return unsupported(ingress, tlp, "bus of the upstream bridge, claimed by nobody");
    return to_port(ingress, 0, tlp, "by ID upstream");
  endfunction

  function pza_route route_cpl(int ingress, pza_tlp tlp);
    if (tlp.kind == 5'b01011) return unsupported(ingress, tlp, "locked completion");
    return route_by_id(ingress, tlp, tlp.requester_id[15:8]);
  endfunction

  function pza_route consumed(string why);
    pza_route route = new();
    route.outcome = OUT_CONSUMED;
    route.reason  = why;
    return route;
  endfunction

  function pza_route malformed_drop(string why);
    pza_route route = dropped({"Malformed: ", why});
    route.error_kind = ERROR_MALFORMED_TLP;
    return route;
  endfunction

  function pza_route dropped(string why);
    pza_route route = new();
    route.outcome = OUT_DROPPED;
    route.reason  = why;
    return route;
  endfunction

  // Forward unless the egress is down: requests get UR, completions and messages are dropped
  function pza_route to_port(int ingress, int egress, pza_tlp tlp, string why);
    if (egress != 0 && port_down[egress]) begin
      if (tlp.is_posted() || tlp.is_cpl()) return dropped("egress port down");
      return unsupported(ingress, tlp, "egress port down");
    end
    return forward(egress, tlp, why);
  endfunction

  function pza_route route_address(int ingress, pza_tlp tlp);
    int target = downstream_claim(tlp);
    bit message = tlp.is_msg();
    if (tlp.kind == 5'b00001 || (tlp.kind >= 5'b01100 && tlp.kind <= 5'b01110))
      return unsupported(ingress, tlp, "locked or atomic request");
    if (ingress == 0) begin
      if (!claims_address_upstream(tlp) || target < 0)
        return unsupported(
            ingress, tlp, "not claimed by the upstream bridge and a downstream bridge"
        );
      if (!message && !(downstream_enable(0, tlp) && downstream_enable(target, tlp)))
        return unsupported(ingress, tlp, "Command enable clear");
      return to_port(ingress, target, tlp, "address routed downstream");
    end
    if (target == ingress) return unsupported(ingress, tlp, "claimed by its own bridge");
    if (target > 0) begin
      if (!message && !(p2p_mask[ingress][target] && bridge[ingress].bus_master_enable() &&
                        downstream_enable(
              target, tlp
          )))
        return unsupported(ingress, tlp, "peer-to-peer mask or enables");
      return to_port(ingress, target, tlp, "peer-to-peer");
    end
    if (claims_address_upstream(tlp))
      return unsupported(ingress, tlp, "upstream window, claimed by nobody");
    if (!message && !(bridge[ingress].bus_master_enable() && bridge[0].bus_master_enable()))
      return unsupported(ingress, tlp, "Bus Master Enable clear");
    return to_port(ingress, 0, tlp, "address routed upstream");
  endfunction

  function bit claims_address_upstream(pza_tlp tlp);
    return claims_address(0, tlp);
  endfunction

  function pza_route route_msg(int ingress, pza_tlp tlp);
    pza_route route = new();
    bit [7:0] code = tlp.msg_code;
    case (tlp.kind[2:0])
      3'b000: begin
        if (ingress == 0) return unsupported(ingress, tlp, "message to the root from the root");
        if (code == 8'h30 || code == 8'h31 || code == 8'h33) begin
          if (code != 8'h30) bridge[ingress].receive_system_error();
          if (!(bridge[ingress].value[15][17] && bridge[0].value[15][17]))
            return dropped("ERR message, SERR# Enable clear");
        end
        return forward(0, tlp, "message to the root");
      end
      3'b001:  return route_address(ingress, tlp);
      3'b010:  return route_by_id(ingress, tlp, tlp.completer_id[15:8]);
      3'b011: begin
        if (ingress != 0) return unsupported(ingress, tlp, "broadcast from a downstream port");
        route.outcome = OUT_BROADCAST;
        route.forwarded = tlp.copy();
        route.reason = "broadcast";
        return route;
      end
      3'b100: begin
        if (code >= 8'h20 && code <= 8'h27) begin
          if (ingress == 0) return malformed_drop("INTx on port 0");
          route.outcome = OUT_CONSUMED;
          route.reason  = "INTx operation, checked by the INTx test";
          return route;
        end
        if (code == 8'h7E) return unsupported(ingress, tlp, "local Vendor_Defined Type 0");
        if (code == 8'h50 && ingress == 0) begin
          if (tlp.ep) return unsupported(ingress, tlp, "poisoned Set_Slot_Power_Limit");
          if (tlp.payload.size() > 0) begin
            power_limit_value = tlp.payload[0][31:24];
            power_limit_scale = tlp.payload[0][17:16];
            power_limit_captured = 1;
          end
          return consumed("Set_Slot_Power_Limit captured");
        end
        return consumed("local message");
      end
      3'b101: begin
        if (ingress == 0) return unsupported(ingress, tlp, "PME_TO_Ack from the root");
        return consumed("PME_TO_Ack gathered");
      end
      default: return consumed("reserved message routing");
    endcase
  endfunction

  // Rule of the ordering table that lets a later TLP pass an earlier one
  static function string pass_rule(pza_tlp later, pza_tlp earlier);
    if (later.is_posted()) return "P past NP or CPL";
    if (!earlier.is_posted()) return "NP and CPL";
    if (later.is_cpl() && later.attr[1]) return "CPL with RO past P";
    if (later.is_cpl() && !later.has_data()) return "CPL without data past P";
    return "NP with IDO past P";
  endfunction

  // Ordering: may a later TLP pass an earlier one of the same ingress and egress
  static function bit may_pass(pza_tlp later, pza_tlp earlier, bit [15:0] posted_ids[$]);
    bit [15:0] later_id = later.is_cpl() ? later.completer_id : later.requester_id;
    if (later.fc_class() == earlier.fc_class()) return 0;
    if (later.is_posted()) return 1;
    if (!earlier.is_posted()) return 1;
    if (later.is_cpl() && (later.attr[1] || !later.has_data())) return 1;
    // IDO passes only when every posted TLP still ahead has one Requester ID other than its own.
    // The switch ignores IDO on completions, so such a completion never passes.
    if (later.attr[2] && !later.is_cpl()) begin
      foreach (posted_ids[i])
      if (posted_ids[i] != posted_ids[0] || posted_ids[i] == later_id) return 0;
      return 1;
    end
    return 0;
  endfunction
endclass

// Traffic and error counters of the management block
class pza_counter_model;
  longint tlp_in[9];
  longint tlp_out[9];
  longint dw_in[9];
  longint dw_out[9];
  int errors[9][15];

  function void clear();
    for (int p = 0; p < 9; p++) begin
      tlp_in[p]  = 0;
      tlp_out[p] = 0;
      dw_in[p]   = 0;
      dw_out[p]  = 0;
      for (int k = 0; k < 15; k++) errors[p][k] = 0;
    end
  endfunction

  function void count_out(int egress, pza_tlp tlp);
    tlp_out[egress]++;
    dw_out[egress] += tlp.size_dw();
  endfunction

  // Count one TLP accepted on a port and whatever its route sends out
  function void count(pza_ref_model model, int ingress, pza_tlp tlp, pza_route route);
    tlp_in[ingress]++;
    dw_in[ingress] += tlp.size_dw();
    case (route.outcome)
      OUT_PORT: count_out(route.egress, route.forwarded);
      OUT_BROADCAST: for (int p = 1; p < 9; p++) if (model.active(p)) count_out(p, route.forwarded);
      OUT_ANSWER: count_out(ingress, route.answer);
      default: ;
    endcase

    // Count one error per TLP, a poisoned TLP only when no other error ranks above it
    if (route.error_kind >= 0) errors[ingress][route.error_kind]++;
    else if (tlp.ep) errors[ingress][ERROR_POISONED_TLP]++;
  endfunction

  // Count an error that routing does not see (Bad TLP, Completer Abort)
  function void count_error(int port, int kind);
    errors[port][kind]++;
  endfunction
endclass
