// Configuration, messages and errors

module pza_cfg
  import pza_pkg::*;
  import pza_cfg_pkg::*;
#(
    parameter logic [15:0] VENDOR_ID   = 16'h1F5A,
    parameter logic [15:0] DEVICE_ID   = 16'h0E48,
    parameter logic [ 7:0] REVISION_ID = 8'h01
) (
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,
    input port_mask_t strap_active,

    // Configuration requests of the upstream port
    input logic ingress_cfg_valid,
    input tlp_hdr_t ingress_cfg_hdr,
    input logic [DW_BITS-1:0] ingress_cfg_data,
    output logic cfg_ingress_ready,
    output logic cfg_ingress_done,

    // Messages consumed by the switch, per ingress
    input port_mask_t ingress_msg_valid,
    input tlp_hdr_t [NUM_PORTS-1:0] ingress_msg_hdr,
    input logic [NUM_PORTS-1:0][DW_BITS-1:0] ingress_msg_data,
    output port_mask_t msg_ingress_ready,
    input logic [NUM_PORTS-1:0][2:0] ingress_cfg_err_message,

    // Switch-generated TLPs per egress
    output port_mask_t cfg_egress_valid,
    output local_tlp_t [NUM_PORTS-1:0] cfg_egress_tlp,
    input port_mask_t egress_cfg_ready,
    output logic [NUM_PORTS-1:0][15:0] cfg_egress_completer_id,
    input port_mask_t egress_cfg_pme_turn_off_sent,
    input port_mask_t egress_cfg_poisoned_request,

    // Routing table of the nine bridges
    output route_table_t cfg_route_table,

    // Errors seen by the ports
    input error_event_t [NUM_PORTS-1:0] link_error,
    input error_event_t [NUM_PORTS-1:0] ingress_error,
    input header_log_t  [NUM_PORTS-1:0] ingress_header_log,

    // Link status per port
    input dl_state_e [NUM_PORTS-1:0] link_dl_state,
    input link_width_t [NUM_PORTS-1:0] phy_link_width,
    input link_rate_t [NUM_PORTS-1:0] phy_link_rate,
    input port_mask_t link_l1_active,

    // Port-down and slot events
    input port_mask_t hotplug_port_down,
    input logic hotplug_cfg_upstream_reset,
    input slot_event_t [NUM_PORTS-1:0] hotplug_cfg_slot_event,
    input error_event_t [NUM_PORTS-1:0] hotplug_error,

    // Port controls
    output port_mask_t cfg_hotplug_secondary_reset,
    output port_mask_t cfg_hotplug_link_disable,
    output port_mask_t cfg_link_d3hot,
    output port_mask_t cfg_phy_retrain_req,

    // Slot controls of the downstream ports
    output port_mask_t cfg_slot_power_enable,
    output logic [NUM_PORTS-1:0][1:0] cfg_slot_attention_led,
    output logic [NUM_PORTS-1:0][1:0] cfg_slot_power_led,

    // Errors the configuration unit detects, for the counters
    output error_event_t [NUM_PORTS-1:0] cfg_error
);

  localparam port_mask_t DownstreamMask = ~port_mask_t'(1);

  port_mask_t bridge_config_reset;
  reg_write_t [NUM_PORTS-1:0] request_bridge_write;
  reg_index_t request_bridge_read_index;
  logic [NUM_PORTS-1:0][31:0] bridge_request_read_data;
  logic [7:0] captured_bus;
  logic [NUM_PORTS-1:0][15:0] bridge_id;
  route_table_t bridge_route;
  port_mask_t bridge_secondary_reset;
  port_mask_t bridge_link_disable;
  port_mask_t bridge_retrain;
  port_mask_t bridge_d3hot;
  port_mask_t bridge_slot_power_enable;
  logic [NUM_PORTS-1:0][1:0] bridge_attention_led;
  logic [NUM_PORTS-1:0][1:0] bridge_power_led;
  port_mask_t bridge_msi_event;
  logic [NUM_PORTS-1:0][63:0] bridge_msi_address;
  logic [NUM_PORTS-1:0][15:0] bridge_msi_data;
  port_mask_t bridge_intx;
  err_signal_t [NUM_PORTS-1:0] bridge_err_signal;
  port_mask_t bridge_system_error;
  logic upstream_system_error;
  logic request_upstream_valid;
  local_tlp_t request_upstream_tlp;
  logic upstream_request_ready;
  logic message_bridge_power_limit_valid;
  logic [7:0] message_bridge_power_limit_value;
  logic [1:0] message_bridge_power_limit_scale;
  logic message_upstream_pme_ack;
  port_mask_t message_egress_valid;
  local_tlp_t [NUM_PORTS-1:0] message_egress_tlp;
  logic upstream_egress_valid;
  local_tlp_t upstream_egress_tlp;
  port_mask_t retrain_q;
  logic request_unsupported;
  logic unsupported_q;
  logic upstream_reset_q;
  logic request_block;
  tlp_hdr_t request_unsupported_hdr;
  error_event_t [NUM_PORTS-1:0] bridge_ingress_error;
  header_log_t [NUM_PORTS-1:0] bridge_header_log;

  // L1 state is not reported in any register
  /* verilator lint_off UNUSEDSIGNAL */
  port_mask_t unused_l1_active;
  assign unused_l1_active = link_l1_active;
  /* verilator lint_on UNUSEDSIGNAL */

  // Register the upstream reset
  // The reset clears thousands of flops, so it is retimed here. Requests stay
  // blocked from the input on, so none is taken before the clear lands.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upstream_reset_q <= 1'b0;
    end else if (upstream_reset_q != hotplug_cfg_upstream_reset) begin
      upstream_reset_q <= hotplug_cfg_upstream_reset;
    end
  end

  assign request_block = hotplug_cfg_upstream_reset || upstream_reset_q;

  // Reset bridge state
  // The upstream bridge's Secondary Bus Reset resets every downstream bridge,
  // and bridges of unused ports stay at their defaults.
  always_comb begin
    bridge_config_reset = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == UPSTREAM_PORT) begin
        bridge_config_reset[port] = upstream_reset_q;
      end else begin
        bridge_config_reset[port] = upstream_reset_q ||
            bridge_secondary_reset[UPSTREAM_PORT] || !strap_active[port];
      end
    end
  end

  // Identify the bridges
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port == UPSTREAM_PORT) begin
        bridge_id[port] = bridge_id_of(captured_bus, 5'd0);
      end else begin
        bridge_id[port] = bridge_id_of(bridge_route[UPSTREAM_PORT].secondary_bus, 5'(port - 1));
      end
    end
  end

  // Serve configuration requests
  pza_cfg_request u_request (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .config_reset               (request_block),
      .strap_downstream_active    (strap_active[NUM_PORTS-1:1]),
      .ingress_cfg_valid          (ingress_cfg_valid),
      .ingress_cfg_hdr            (ingress_cfg_hdr),
      .ingress_cfg_data           (ingress_cfg_data),
      .cfg_ingress_ready          (cfg_ingress_ready),
      .cfg_ingress_done           (cfg_ingress_done),
      .request_bridge_write       (request_bridge_write),
      .request_bridge_read_index  (request_bridge_read_index),
      .bridge_request_read_data   (bridge_request_read_data),
      .bridge_request_internal_bus(bridge_route[UPSTREAM_PORT].secondary_bus),
      .bridge_request_id          (bridge_id),
      .request_bridge_captured_bus(captured_bus),
      .request_unsupported        (request_unsupported),
      .request_unsupported_hdr    (request_unsupported_hdr),
      .request_upstream_valid     (request_upstream_valid),
      .request_upstream_tlp       (request_upstream_tlp),
      .upstream_request_ready     (upstream_request_ready)
  );

  // Merge the errors of each port
  // Unsupported configuration requests are the upstream port's own errors,
  // and the hot-plug unit reports Surprise Down and Completer Abort.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      bridge_ingress_error[port] = ingress_error[port] | hotplug_error[port];
    end
    bridge_header_log = ingress_header_log;
    bridge_ingress_error[UPSTREAM_PORT].unsupported = ingress_error[UPSTREAM_PORT].unsupported ||
        request_unsupported;
    if (request_unsupported && !ingress_header_log[UPSTREAM_PORT].valid) begin
      bridge_header_log[UPSTREAM_PORT].valid = 1'b1;
      bridge_header_log[UPSTREAM_PORT].hdr   = request_unsupported_hdr;
    end
  end

  // Bridges
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_bridge
    pza_cfg_bridge #(
        .PORT       (port),
        .VENDOR_ID  (VENDOR_ID),
        .DEVICE_ID  (DEVICE_ID),
        .REVISION_ID(REVISION_ID)
    ) u_bridge (
        .clk(clk),
        .rst_n(rst_n),
        .config_reset(bridge_config_reset[port]),
        .strap_lane_mode(strap_lane_mode),
        .request_bridge_write(request_bridge_write[port]),
        .request_bridge_read_index(request_bridge_read_index),
        .bridge_request_read_data(bridge_request_read_data[port]),
        .link_dl_state(link_dl_state[port]),
        .phy_link_width(phy_link_width[port]),
        .phy_link_rate(phy_link_rate[port]),
        .hotplug_slot_event(hotplug_cfg_slot_event[port]),
        .link_error(link_error[port]),
        .ingress_error(bridge_ingress_error[port]),
        .ingress_header_log(bridge_header_log[port]),
        .egress_bridge_poisoned_request(egress_cfg_poisoned_request[port]),
        .ingress_system_error_message    (port != UPSTREAM_PORT && ingress_cfg_err_message[port][2:1] != '0),
        .message_bridge_system_error((port == UPSTREAM_PORT) ? upstream_system_error : 1'b0),
        .message_bridge_power_limit_valid(message_bridge_power_limit_valid),
        .message_bridge_power_limit_value(message_bridge_power_limit_value),
        .message_bridge_power_limit_scale(message_bridge_power_limit_scale),
        .bridge_route(bridge_route[port]),
        .bridge_secondary_reset(bridge_secondary_reset[port]),
        .bridge_link_disable(bridge_link_disable[port]),
        .bridge_retrain(bridge_retrain[port]),
        .bridge_d3hot(bridge_d3hot[port]),
        .bridge_slot_power_enable(bridge_slot_power_enable[port]),
        .bridge_attention_led(bridge_attention_led[port]),
        .bridge_power_led(bridge_power_led[port]),
        .bridge_msi_event(bridge_msi_event[port]),
        .bridge_msi_address(bridge_msi_address[port]),
        .bridge_msi_data(bridge_msi_data[port]),
        .bridge_intx(bridge_intx[port]),
        .bridge_err_signal(bridge_err_signal[port])
    );
  end

  // Gather system errors seen on the internal bus
  // Messages of the downstream bridges and those they forward from their
  // links reach the upstream bridge's secondary side.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      bridge_system_error[port] = port != UPSTREAM_PORT &&
          (bridge_err_signal[port].fatal || bridge_err_signal[port].nonfatal ||
           (bridge_route[port].bridge_serr_enable && ingress_cfg_err_message[port][2:1] != '0));
    end
  end

  assign upstream_system_error = bridge_system_error != '0;

  // Send switch TLPs toward the root
  pza_cfg_upstream u_upstream (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .config_reset                (upstream_reset_q),
      .request_upstream_valid      (request_upstream_valid),
      .request_upstream_tlp        (request_upstream_tlp),
      .upstream_request_ready      (upstream_request_ready),
      .bridge_upstream_id          (bridge_id),
      .bridge_upstream_serr_forward(bridge_route[UPSTREAM_PORT].bridge_serr_enable),
      .bridge_upstream_err_signal  (bridge_err_signal),
      .bridge_upstream_msi_event   (bridge_msi_event),
      .bridge_upstream_msi_address (bridge_msi_address),
      .bridge_upstream_msi_data    (bridge_msi_data),
      .bridge_upstream_intx        (bridge_intx),
      .message_upstream_pme_ack    (message_upstream_pme_ack),
      .cfg_egress_valid            (upstream_egress_valid),
      .cfg_egress_tlp              (upstream_egress_tlp),
      .egress_cfg_ready            (egress_cfg_ready[UPSTREAM_PORT])
  );

  // Consume and originate messages
  pza_cfg_message u_message (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .config_reset                    (upstream_reset_q),
      .strap_active                    (strap_active),
      .ingress_msg_valid               (ingress_msg_valid),
      .ingress_msg_hdr                 (ingress_msg_hdr),
      .ingress_msg_data                (ingress_msg_data),
      .msg_ingress_ready               (msg_ingress_ready),
      .egress_cfg_pme_turn_off_sent    (egress_cfg_pme_turn_off_sent),
      .hotplug_port_down               (hotplug_port_down),
      .link_dl_state                   (link_dl_state),
      .bridge_message_id               (bridge_id),
      .message_bridge_power_limit_valid(message_bridge_power_limit_valid),
      .message_bridge_power_limit_value(message_bridge_power_limit_value),
      .message_bridge_power_limit_scale(message_bridge_power_limit_scale),
      .message_upstream_pme_ack        (message_upstream_pme_ack),
      .message_egress_valid            (message_egress_valid),
      .message_egress_tlp              (message_egress_tlp),
      .egress_message_ready            (egress_cfg_ready)
  );

  // Drive the egress TLP ports
  always_comb begin
    cfg_egress_valid = message_egress_valid;
    cfg_egress_tlp = message_egress_tlp;
    cfg_egress_valid[UPSTREAM_PORT] = upstream_egress_valid;
    cfg_egress_tlp[UPSTREAM_PORT] = upstream_egress_tlp;
  end

  assign cfg_egress_completer_id = bridge_id;

  // Count unsupported configuration requests at the upstream port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unsupported_q <= 1'b0;
    end else if (unsupported_q || request_unsupported) begin
      unsupported_q <= request_unsupported;
    end
  end

  always_comb begin
    cfg_error = '0;
    cfg_error[UPSTREAM_PORT].unsupported = unsupported_q;
  end
  assign cfg_route_table = bridge_route;

  // Drive port controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retrain_q <= '0;
    end else if (retrain_q != '0 || bridge_retrain != '0) begin
      retrain_q <= bridge_retrain & strap_active & DownstreamMask;
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_hotplug_secondary_reset[port] = port != UPSTREAM_PORT && strap_active[port] &&
          (bridge_secondary_reset[port] || bridge_secondary_reset[UPSTREAM_PORT]);
    end
  end

  assign cfg_hotplug_link_disable = bridge_link_disable & strap_active & DownstreamMask;
  assign cfg_link_d3hot = bridge_d3hot & strap_active;
  assign cfg_phy_retrain_req = retrain_q;
  assign cfg_slot_power_enable = bridge_slot_power_enable & strap_active & DownstreamMask;
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_slot_attention_led[port] = DownstreamMask[port] && strap_active[port] ?
          bridge_attention_led[port] : 2'b00;
      cfg_slot_power_led[port] = DownstreamMask[port] && strap_active[port] ?
          bridge_power_led[port] : 2'b00;
    end
  end

endmodule
