// Configuration request sequencer

module pza_cfg_request
  import pza_pkg::*;
  import pza_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic config_reset,
    input logic [NUM_DOWN_PORTS-1:0] strap_downstream_active,

    // Requests from the upstream ingress
    input logic ingress_cfg_valid,
    input tlp_hdr_t ingress_cfg_hdr,
    input logic [DW_BITS-1:0] ingress_cfg_data,
    output logic cfg_ingress_ready,
    output logic cfg_ingress_done,

    // Bridge registers
    output reg_write_t [NUM_PORTS-1:0] request_bridge_write,
    output reg_index_t request_bridge_read_index,
    input logic [NUM_PORTS-1:0][31:0] bridge_request_read_data,
    input logic [7:0] bridge_request_internal_bus,
    input logic [NUM_PORTS-1:0][15:0] bridge_request_id,
    output logic [7:0] request_bridge_captured_bus,

    // Unsupported Request error of the upstream port
    output logic request_unsupported,
    output tlp_hdr_t request_unsupported_hdr,

    // Completion toward the upstream egress
    output logic request_upstream_valid,
    output local_tlp_t request_upstream_tlp,
    input logic upstream_request_ready
);

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_DECODE,
    STATE_ACCESS,
    STATE_COMMIT,
    STATE_RESPOND
  } state_e;

  localparam logic [11:0] ConfigByteCount = 12'd4;

  state_e state_q;
  state_e state_next;
  port_mask_t target_mask_q;
  port_mask_t decode_mask;
  logic [31:0] target_read_data;
  logic [15:0] target_id_value;
  logic ready_q;
  logic done_q;
  tlp_hdr_t hdr_q;
  logic [DW_BITS-1:0] data_q;
  logic hit_q;
  logic [31:0] read_data_q;
  logic [7:0] captured_bus_q;
  logic accept;
  logic is_write;
  logic [15:0] target_id;
  logic [7:0] target_bus;
  logic [4:0] target_device;
  logic [2:0] target_function;
  logic decode_hit;
  port_t decode_target;
  logic capture_bus;
  logic [15:0] completer_id;
  tlp_hdr_t completion_hdr;

  assign accept   = ingress_cfg_valid && ready_q && !config_reset;
  assign is_write = hdr_has_data(hdr_q);

  // Sequence one request at a time
  always_comb begin
    case (state_q)
      STATE_IDLE: state_next = accept ? STATE_DECODE : STATE_IDLE;
      STATE_DECODE: state_next = STATE_ACCESS;
      STATE_ACCESS: state_next = STATE_COMMIT;
      STATE_COMMIT: state_next = STATE_RESPOND;
      STATE_RESPOND: state_next = upstream_request_ready ? STATE_IDLE : STATE_RESPOND;
      default: state_next = STATE_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_IDLE;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // Take a request only when idle and out of the upstream reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= !config_reset && !accept &&
          (state_q == STATE_IDLE || (state_q == STATE_RESPOND && upstream_request_ready));
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      hdr_q  <= ingress_cfg_hdr;
      data_q <= ingress_cfg_data;
    end
  end

  // Decode the target bridge
  // Type 0 requests reach the upstream bridge. Type 1 requests here carry
  // the internal bus number, and device d is the bridge of port d+1.
  assign target_id = hdr_cfg_target_id(hdr_q);
  assign target_bus = target_id[15:8];
  assign target_device = target_id[7:3];
  assign target_function = target_id[2:0];

  assign decode_target = (hdr_type(
      hdr_q
  ) == TYPE_CFG1) ? port_t'(target_device[2:0]) + port_t'(1) : port_t'(UPSTREAM_PORT);
  assign decode_hit = (hdr_type(
      hdr_q
  ) == TYPE_CFG0) ? target_function == 3'd0 : (hdr_type(
      hdr_q
  ) == TYPE_CFG1) && target_bus == bridge_request_internal_bus && target_device < 5'd8 &&
      target_function == 3'd0 && strap_downstream_active[target_device[2:0]];

  assign capture_bus = state_q == STATE_DECODE && hdr_type(hdr_q) == TYPE_CFG0 && is_write;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      target_mask_q <= '0;
      hit_q <= 1'b0;
    end else if (state_q == STATE_DECODE) begin
      target_mask_q <= decode_mask;
      hit_q <= decode_hit;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      captured_bus_q <= '0;
    end else if (config_reset || capture_bus) begin
      captured_bus_q <= config_reset ? '0 : target_bus;
    end
  end

  assign request_bridge_captured_bus = captured_bus_q;

  // Select the target bridge one-hot
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      decode_mask[port] = decode_target == port_t'(port);
    end
  end

  always_comb begin
    target_read_data = '0;
    target_id_value  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      target_read_data = target_read_data | (target_mask_q[port] ? bridge_request_read_data[port] : '0);
      target_id_value = target_id_value | (target_mask_q[port] ? bridge_request_id[port] : '0);
    end
  end

  // Access the target bridge
  assign request_bridge_read_index = hdr_cfg_register(hdr_q);

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      request_bridge_write[port].valid = state_q == STATE_ACCESS && hit_q && is_write &&
          target_mask_q[port];
      request_bridge_write[port].index = hdr_cfg_register(hdr_q);
      request_bridge_write[port].byte_enable = hdr_first_be(hdr_q);
      request_bridge_write[port].data = swap_bytes(data_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_data_q <= '0;
    end else if (state_q == STATE_ACCESS) begin
      read_data_q <= target_read_data & byte_mask(hdr_first_be(hdr_q));
    end
  end

  // Signal done once the routing fields show the write
  // The downstream bridges follow the upstream Secondary Bus Reset one cycle
  // after it is written, so done waits one cycle beyond the register write.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= state_q == STATE_COMMIT;
    end
  end

  assign cfg_ingress_ready = ready_q && !config_reset;
  assign request_unsupported = state_q == STATE_ACCESS && !hit_q;
  assign request_unsupported_hdr = hdr_q;
  assign cfg_ingress_done = done_q;

  // Build the completion
  assign completer_id = hit_q ? target_id_value : bridge_request_id[UPSTREAM_PORT];

  always_comb begin
    completion_hdr = '0;
    completion_hdr[0][31:29] = (hit_q && !is_write) ? FMT_3DW_DATA : FMT_3DW_NO_DATA;
    completion_hdr[0][28:24] = TYPE_CPL;
    completion_hdr[0][23] = hdr_q[0][23];
    completion_hdr[0][22:20] = hdr_q[0][22:20];
    completion_hdr[0][19] = hdr_q[0][19];
    completion_hdr[0][18] = hdr_q[0][18];
    completion_hdr[0][13:12] = hdr_q[0][13:12];
    completion_hdr[0][9:0] = (hit_q && !is_write) ? 10'd1 : 10'd0;
    completion_hdr[1][31:16] = completer_id;
    completion_hdr[1][15:13] = hit_q ? CPL_SC : CPL_UR;
    completion_hdr[1][11:0] = ConfigByteCount;
    completion_hdr[2][31:16] = hdr_requester_id(hdr_q);
    completion_hdr[2][15:8] = hdr_q[1][15:8];
  end

  assign request_upstream_valid = state_q == STATE_RESPOND;
  assign request_upstream_tlp.hdr = completion_hdr;
  assign request_upstream_tlp.data = (hit_q && !is_write) ? swap_bytes(read_data_q) : '0;

endmodule
