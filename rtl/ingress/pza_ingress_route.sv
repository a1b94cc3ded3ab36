// Header checks and route lookup

module pza_ingress_route
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk,
    input logic rst_n,

    // Header in, one per cycle
    input logic check_route_valid,
    input tlp_hdr_t check_route_hdr,
    input route_table_t cfg_route_table,
    input port_mask_t route_active,
    input port_mask_t route_down,
    input port_mask_t [NUM_PORTS-1:0] route_p2p_allow,

    // Outcome one cycle later
    output logic route_check_valid,
    output route_result_t route_check_result
);

  localparam port_t THIS_PORT = port_t'(SLOT);
  localparam bit UPSTREAM = (SLOT == UPSTREAM_PORT);

  // Decode the header
  logic [ 2:0] fmt;
  logic [ 4:0] tlp_type;
  logic [10:0] length_dw;
  logic [63:0] address;
  logic [ 7:0] target_bus;
  logic [ 4:0] target_device;
  logic [ 2:0] target_function;
  logic [ 3:0] first_be;
  logic [ 3:0] last_be;

  assign fmt = hdr_fmt(check_route_hdr);
  assign tlp_type = hdr_type(check_route_hdr);
  assign length_dw = hdr_length(check_route_hdr);
  assign address = hdr_address(check_route_hdr);
  assign first_be = hdr_first_be(check_route_hdr);
  assign last_be = hdr_last_be(check_route_hdr);

  logic is_memory;
  logic is_locked;
  logic is_io;
  logic is_cfg;
  logic is_cpl;
  logic is_message;
  logic is_atomic;
  logic has_data;
  logic is_4dw;

  assign has_data = fmt[1];
  assign is_4dw = fmt[0];
  assign is_memory = (tlp_type == TYPE_MEM) || (tlp_type == TYPE_MEM_LOCKED);
  assign is_locked = (tlp_type == TYPE_MEM_LOCKED);
  assign is_io = (tlp_type == TYPE_IO);
  assign is_cfg = (tlp_type == TYPE_CFG0) || (tlp_type == TYPE_CFG1);
  assign is_cpl = (tlp_type == TYPE_CPL) || (tlp_type == TYPE_CPL_LOCKED);
  assign is_message = (tlp_type[4:3] == 2'b10);
  assign is_atomic = (tlp_type == 5'b01100) || (tlp_type == 5'b01101) || (tlp_type == 5'b01110);

  // Pick the bus of ID-routed TLPs
  always_comb begin
    target_bus = check_route_hdr[2][31:24];
    target_device = check_route_hdr[2][23:19];
    target_function = check_route_hdr[2][18:16];
    if (is_cpl) begin
      target_bus = hdr_cpl_requester_id(check_route_hdr) [15:8];
      target_device = hdr_cpl_requester_id(check_route_hdr) [7:3];
      target_function = hdr_cpl_requester_id(check_route_hdr) [2:0];
    end
  end

  // Payload limit of this port's Max_Payload_Size, 128 to 512 bytes
  logic [10:0] payload_limit;
  logic [ 2:0] max_payload_size;

  assign max_payload_size = cfg_route_table[SLOT].max_payload_size;
  assign payload_limit = (max_payload_size >= 3'd2) ? 11'd128 :
      (max_payload_size == 3'd1) ? 11'd64 : 11'd32;

  // Messages that must use traffic class 0
  logic [7:0] message_code;
  logic tc_zero_message;

  assign message_code = hdr_message_code(check_route_hdr);
  assign tc_zero_message = (message_code == MSG_UNLOCK) ||
      (message_code == MSG_PM_ACTIVE_STATE_NAK) || (message_code == MSG_PM_PME) ||
      (message_code == MSG_PME_TURN_OFF) || (message_code == MSG_PME_TO_ACK) ||
      (message_code == MSG_ERR_COR) || (message_code == MSG_ERR_NONFATAL) ||
      (message_code == MSG_ERR_FATAL) || (message_code == MSG_SET_SLOT_POWER_LIMIT) ||
      ((message_code >= MSG_ASSERT_INTA) && (message_code <= MSG_DEASSERT_INTD));

  // Malformed header checks
  logic malformed;

  always_comb begin
    logic bad_format;
    logic bad_enables;
    logic crosses_page;
    logic [12:0] page_end;
    bad_format = 1'b0;
    if (fmt[2]) begin
      bad_format = 1'b1;
    end else if (is_memory) begin
      bad_format = is_locked && has_data;
    end else if (is_io || is_cfg) begin
      bad_format = is_4dw || (length_dw != 11'd1) || (hdr_tc(check_route_hdr) != '0) ||
          (hdr_attr(check_route_hdr) [1:0] != '0) || (last_be != '0);
    end else if (is_cpl) begin
      bad_format = is_4dw;
    end else if (is_message) begin
      bad_format = !is_4dw || (tc_zero_message && (hdr_tc(check_route_hdr) != '0));
    end else if (is_atomic) begin
      bad_format = !has_data;
    end else begin
      bad_format = 1'b1;
    end
    bad_enables = 1'b0;
    if (is_memory) begin
      bad_enables = (length_dw == 11'd1) ? (last_be != '0) : ((last_be == '0) || (first_be == '0));
    end
    page_end = {1'b0, address[11:0]} + {length_dw, 2'b00};
    crosses_page = is_memory && (page_end > 13'h1000);
    malformed = bad_format || bad_enables || crosses_page ||
        (has_data && (length_dw > payload_limit));
  end

  // Windows and bus ranges of every bridge
  port_mask_t memory_hit;
  port_mask_t io_hit;
  port_mask_t bus_hit;
  port_mask_t secondary_hit;

  always_comb begin
    // Only the windows and bus numbers of each bridge are looked at here
    /* verilator lint_off UNUSEDSIGNAL */
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      route_bridge_t bridge;
      logic in_memory;
      logic in_prefetch;
      bridge = cfg_route_table[port];
      in_memory = (address[63:32] == '0) && (address[31:20] >= bridge.memory_base) &&
          (address[31:20] <= bridge.memory_limit);
      in_prefetch = (address[63:20] >= bridge.prefetch_base) &&
          (address[63:20] <= bridge.prefetch_limit);
      memory_hit[port] = in_memory || in_prefetch;
      io_hit[port] = (address[63:32] == '0) && (address[31:12] >= bridge.io_base) &&
          (address[31:12] <= bridge.io_limit);
      // A downstream bridge still at Secondary Bus Number 0 claims no bus
      bus_hit[port] = (target_bus >= bridge.secondary_bus) &&
          (target_bus <= bridge.subordinate_bus) &&
          ((port == UPSTREAM_PORT) || (bridge.secondary_bus != '0));
      secondary_hit[port] = (target_bus == bridge.secondary_bus);
    end
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Stage the lookups
  logic valid_q;
  tlp_hdr_t hdr_q;
  logic malformed_q;
  port_mask_t memory_hit_q;
  port_mask_t io_hit_q;
  port_mask_t bus_hit_q;
  port_mask_t secondary_hit_q;
  logic [4:0] target_device_q;
  logic [2:0] target_function_q;
  route_table_t table_q;
  port_mask_t down_q;
  port_mask_t active_q;
  port_mask_t [NUM_PORTS-1:0] p2p_allow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= check_route_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (check_route_valid) begin
      hdr_q <= check_route_hdr;
      malformed_q <= malformed;
      memory_hit_q <= memory_hit & route_active;
      io_hit_q <= io_hit & route_active;
      bus_hit_q <= bus_hit & route_active;
      secondary_hit_q <= secondary_hit & route_active;
      target_device_q <= target_device;
      target_function_q <= target_function;
      table_q <= cfg_route_table;
      down_q <= route_down;
      active_q <= route_active;
      p2p_allow_q <= route_p2p_allow;
    end
  end

  // Resolve the egress
  logic [2:0] fmt_q;
  logic [4:0] type_q;

  assign fmt_q  = hdr_fmt(hdr_q);
  assign type_q = hdr_type(hdr_q);

  function automatic logic [PORT_W:0] lowest_downstream(port_mask_t hits);
    for (int unsigned port = 1; port < NUM_PORTS; port++) begin
      if (hits[port]) return {1'b1, PORT_W'(port)};
    end
    return '0;
  endfunction

  // Only the enables of the bridges matter once the windows are looked up
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    route_result_t result;
    logic [PORT_W:0] memory_claim;
    logic [PORT_W:0] io_claim;
    logic [PORT_W:0] bus_claim;
    logic [PORT_W:0] claim;
    logic upward;
    logic request;
    logic message;
    logic gated;
    logic peer_allowed;
    logic posted;
    logic down_enable;
    logic up_enable;
    route_bridge_t own;
    route_bridge_t up_bridge;
    logic [7:0] code;
    logic [2:0] message_route_q;
    logic egress_down;

    own = table_q[SLOT];
    up_bridge = table_q[UPSTREAM_PORT];
    code = hdr_message_code(hdr_q);
    message_route_q = type_q[2:0];
    memory_claim = lowest_downstream(memory_hit_q);
    io_claim = lowest_downstream(io_hit_q);
    bus_claim = lowest_downstream(bus_hit_q);

    result = '0;
    result.tlp_class = header_class(fmt_q, type_q);
    result.malformed = malformed_q;
    result.poisoned = hdr_ep(hdr_q);
    posted = (result.tlp_class == CLASS_P);
    request = (result.tlp_class != CLASS_CPL);

    // Command enables gate requests only, and the peer-to-peer mask spares messages by address
    message = (type_q[4:3] == 2'b10);
    gated = request && !message;
    result.kind = ROUTE_UNSUPPORTED;
    result.egress = THIS_PORT;
    claim = '0;
    upward = 1'b0;
    down_enable = 1'b0;
    up_enable = 1'b0;
    egress_down = 1'b0;
    peer_allowed = 1'b0;

    if (type_q == TYPE_MEM || type_q == TYPE_MEM_LOCKED ||
        (type_q[4:3] == 2'b10 && message_route_q == MSG_ROUTE_ADDRESS)) begin
      // Address routing on the memory windows
      claim = memory_claim;
      upward = !memory_hit_q[UPSTREAM_PORT];
      down_enable = claim[PORT_W] && port_bridge(table_q, claim[PORT_W-1:0]).memory_enable;
      up_enable = up_bridge.memory_enable;
    end else if (type_q == TYPE_IO) begin
      claim = io_claim;
      upward = !io_hit_q[UPSTREAM_PORT];
      down_enable = claim[PORT_W] && port_bridge(table_q, claim[PORT_W-1:0]).io_enable;
      up_enable = up_bridge.io_enable;
    end else begin
      // ID routing
      claim = bus_claim;
      upward = !bus_hit_q[UPSTREAM_PORT];
      down_enable = 1'b1;
      up_enable = 1'b1;
    end

    if (type_q == TYPE_CFG0 || type_q == TYPE_CFG1) begin
      // Configuration requests of the upstream port only
      result.kind = ROUTE_UNSUPPORTED;
      if (UPSTREAM) begin
        if (type_q == TYPE_CFG0) begin
          if (target_function_q == '0) result.kind = ROUTE_CONFIG;
        end else if (!bus_hit_q[UPSTREAM_PORT]) begin
          result.kind = ROUTE_UNSUPPORTED;
        end else if (secondary_hit_q[UPSTREAM_PORT]) begin
          if (target_function_q == '0 && target_device_q < 5'(NUM_DOWN_PORTS) && port_bit(
                  active_q, port_t'(target_device_q + 1'b1)
              )) begin
            result.kind = ROUTE_CONFIG;
          end
        end else if (claim[PORT_W]) begin
          result.egress = claim[PORT_W-1:0];
          if (port_bit(secondary_hit_q, claim[PORT_W-1:0])) begin
            if (target_device_q == '0 || port_bridge(
                    table_q, claim[PORT_W-1:0]
                ).ari_forwarding) begin
              result.kind = ROUTE_PORT;
              result.convert_type0 = 1'b1;
            end
          end else begin
            result.kind = ROUTE_PORT;
          end
        end
      end
    end else if (type_q[4:3] == 2'b10 && message_route_q != MSG_ROUTE_ADDRESS &&
                 message_route_q != MSG_ROUTE_ID) begin
      // Implicitly routed messages
      result.kind = ROUTE_DROP;
      case (message_route_q)
        MSG_ROUTE_ROOT: begin
          if (!UPSTREAM) begin
            result.kind   = ROUTE_PORT;
            result.egress = port_t'(UPSTREAM_PORT);
            if (code == MSG_ERR_COR || code == MSG_ERR_NONFATAL || code == MSG_ERR_FATAL) begin
              result.error_message = (code == MSG_ERR_COR) ? 3'b001 :
                  (code == MSG_ERR_NONFATAL) ? 3'b010 : 3'b100;
              if (!own.bridge_serr_enable || !up_bridge.bridge_serr_enable)
                result.kind = ROUTE_DROP;
            end
          end else begin
            result.unsupported = 1'b1;
          end
        end
        MSG_ROUTE_BROADCAST: begin
          if (UPSTREAM) begin
            result.kind = ROUTE_BROADCAST;
          end else begin
            result.unsupported = 1'b1;
          end
        end
        MSG_ROUTE_LOCAL: begin
          if (code >= MSG_ASSERT_INTA && code <= MSG_DEASSERT_INTD) begin
            if (!UPSTREAM) begin
              result.kind = ROUTE_PORT;
              result.egress = port_t'(UPSTREAM_PORT);
              result.intx_op = (code <= MSG_ASSERT_INTD) ? INTX_ASSERT : INTX_DEASSERT;
              result.intx_pin = code[1:0] + 2'(SLOT) - 2'd1;
            end else begin
              result.malformed = 1'b1;
            end
          end else if (code == MSG_VENDOR_TYPE1) begin
            result.kind = ROUTE_DROP;
          end else if (code == MSG_VENDOR_TYPE0) begin
            result.unsupported = 1'b1;
          end else begin
            result.kind = ROUTE_MESSAGE;
          end
        end
        MSG_ROUTE_GATHER: begin
          if (!UPSTREAM) begin
            result.kind = ROUTE_MESSAGE;
          end else begin
            result.unsupported = 1'b1;
          end
        end
        // Reserved routing is consumed like any other unknown message
        default: result.kind = ROUTE_DROP;
      endcase
    end else if (type_q == TYPE_MEM_LOCKED || type_q == 5'b01100 || type_q == 5'b01101 ||
                 type_q == 5'b01110) begin
      result.kind = ROUTE_UNSUPPORTED;
    end else if (type_q == TYPE_CPL_LOCKED) begin
      result.kind = ROUTE_DROP;
      result.unexpected_completion = 1'b1;
    end else begin
      // Address and ID routing through the bridges, downstream claims first
      if (UPSTREAM) begin
        if (!upward && claim[PORT_W] && (down_enable || !gated) && (up_enable || !gated)) begin
          result.kind   = ROUTE_PORT;
          result.egress = claim[PORT_W-1:0];
        end
      end else if (claim[PORT_W]) begin
        if (claim[PORT_W-1:0] != THIS_PORT) begin
          peer_allowed = port_bit(p2p_allow_q[SLOT], claim[PORT_W-1:0]) ||
              (message && message_route_q == MSG_ROUTE_ADDRESS);
          if (!request || (peer_allowed && (!gated || (own.bus_master_enable && down_enable)))) begin
            result.kind   = ROUTE_PORT;
            result.egress = claim[PORT_W-1:0];
          end
        end
      end else if (upward) begin
        if (!gated || (own.bus_master_enable && up_bridge.bus_master_enable)) begin
          result.kind   = ROUTE_PORT;
          result.egress = port_t'(UPSTREAM_PORT);
        end
      end

      // Messages by ID to the internal bus are consumed
      if (message && message_route_q == MSG_ROUTE_ID && result.kind != ROUTE_PORT &&
          secondary_hit_q[UPSTREAM_PORT] && !(!UPSTREAM && claim[PORT_W])) begin
        result.kind = ROUTE_DROP;
      end
      if (result.kind != ROUTE_PORT && !request) begin
        result.unexpected_completion = 1'b1;
      end
    end

    // Down egress ports take nothing
    if ((result.kind == ROUTE_PORT) && port_bit(down_q, result.egress)) begin
      result.kind = ROUTE_UNSUPPORTED;
      egress_down = 1'b1;
    end

    // A poisoned Set_Slot_Power_Limit from the root is refused, not captured
    if (UPSTREAM && result.poisoned && type_q[4:3] == 2'b10 &&
        message_route_q == MSG_ROUTE_LOCAL && code == MSG_SET_SLOT_POWER_LIMIT) begin
      result.kind = ROUTE_UNSUPPORTED;
      result.poisoned = 1'b0;
    end

    // Log failed requests, then drop the posted ones and completions
    if (result.kind == ROUTE_UNSUPPORTED && request && !egress_down) begin
      result.unsupported = 1'b1;
    end
    if (result.kind == ROUTE_UNSUPPORTED && (posted || !request)) begin
      result.kind = ROUTE_DROP;
    end

    // Malformed TLPs are dropped before anything else
    if (result.malformed) begin
      result.kind = ROUTE_DROP;
      result.unsupported = 1'b0;
      result.unexpected_completion = 1'b0;
      result.error_message = '0;
    end

    // A poisoned request to the switch itself is not applied
    if (result.poisoned && result.kind == ROUTE_CONFIG) begin
      result.kind = ROUTE_UNSUPPORTED;
    end

    route_check_result = result;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  assign route_check_valid = valid_q;

endmodule
