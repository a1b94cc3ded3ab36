// Virtual PCI-to-PCI bridge

module pza_cfg_bridge
  import pza_pkg::*;
  import pza_cfg_pkg::*;
#(
    parameter int unsigned PORT = 0,
    parameter logic [15:0] VENDOR_ID = 16'h0000,
    parameter logic [15:0] DEVICE_ID = 16'h0000,
    parameter logic [7:0] REVISION_ID = 8'h00
) (
    input logic clk,
    input logic rst_n,
    input logic config_reset,
    input lane_mode_e strap_lane_mode,

    // Register access
    input reg_write_t request_bridge_write,
    input reg_index_t request_bridge_read_index,
    output logic [31:0] bridge_request_read_data,

    // Link, slot and error inputs of the port
    input dl_state_e link_dl_state,
    input link_width_t phy_link_width,
    input link_rate_t phy_link_rate,
    input slot_event_t hotplug_slot_event,
    input error_event_t link_error,
    input error_event_t ingress_error,
    input header_log_t ingress_header_log,
    input logic egress_bridge_poisoned_request,
    input logic ingress_system_error_message,
    input logic message_bridge_system_error,
    input logic message_bridge_power_limit_valid,
    input logic [7:0] message_bridge_power_limit_value,
    input logic [1:0] message_bridge_power_limit_scale,

    // Routing and port controls
    output route_bridge_t bridge_route,
    output logic bridge_secondary_reset,
    output logic bridge_link_disable,
    output logic bridge_retrain,
    output logic bridge_d3hot,
    output logic bridge_slot_power_enable,
    output logic [1:0] bridge_attention_led,
    output logic [1:0] bridge_power_led,

    // Interrupts and error signaling
    output logic bridge_msi_event,
    output logic [63:0] bridge_msi_address,
    output logic [15:0] bridge_msi_data,
    output logic bridge_intx,
    output err_signal_t bridge_err_signal
);

  localparam bit Upstream = (PORT == 0);

  logic [31:0] header_read_data;
  logic [31:0] capability_read_data;
  logic [31:0] aer_read_data;
  route_bridge_t header_route;
  logic parity_response;
  logic interrupt_disable;
  logic secondary_parity_response;
  logic [3:0] error_reporting;
  logic [2:0] max_payload_size;
  logic signaled_abort;
  logic [15:0] status_set;
  logic [15:0] secondary_status_set;
  logic [3:0] device_status_set;
  logic parity_error;
  logic poisoned_completion;
  logic ari_forwarding;
  logic hotplug_interrupt;
  logic msi_enable;
  logic msi_interrupt;
  logic msi_interrupt_q;
  logic intx_pending;
  err_signal_t aer_signal;

  // Type 1 header
  pza_cfg_header #(
      .UPSTREAM   (Upstream),
      .VENDOR_ID  (VENDOR_ID),
      .DEVICE_ID  (DEVICE_ID),
      .REVISION_ID(REVISION_ID)
  ) u_header (
      .clk                                    (clk),
      .rst_n                                  (rst_n),
      .config_reset                           (config_reset),
      .bridge_header_write                    (request_bridge_write),
      .bridge_header_read_index               (request_bridge_read_index),
      .header_bridge_read_data                (header_read_data),
      .bridge_header_interrupt_status         (intx_pending),
      .bridge_header_status_set               (status_set),
      .bridge_header_secondary_status_set     (secondary_status_set),
      .header_bridge_route                    (header_route),
      .header_bridge_parity_response          (parity_response),
      .header_bridge_interrupt_disable        (interrupt_disable),
      .header_bridge_secondary_parity_response(secondary_parity_response),
      .header_bridge_secondary_reset          (bridge_secondary_reset)
  );

  // Capabilities
  pza_cfg_capability #(
      .PORT(PORT)
  ) u_capability (
      .clk                                (clk),
      .rst_n                              (rst_n),
      .config_reset                       (config_reset),
      .strap_lane_mode                    (strap_lane_mode),
      .bridge_capability_write            (request_bridge_write),
      .bridge_capability_read_index       (request_bridge_read_index),
      .capability_bridge_read_data        (capability_read_data),
      .link_dl_state                      (link_dl_state),
      .phy_link_width                     (phy_link_width),
      .phy_link_rate                      (phy_link_rate),
      .hotplug_slot_event                 (hotplug_slot_event),
      .bridge_capability_device_status_set(device_status_set),
      .bridge_capability_power_limit_valid(message_bridge_power_limit_valid),
      .bridge_capability_power_limit_value(message_bridge_power_limit_value),
      .bridge_capability_power_limit_scale(message_bridge_power_limit_scale),
      .capability_bridge_error_reporting  (error_reporting),
      .capability_bridge_max_payload_size (max_payload_size),
      .capability_bridge_d3hot            (bridge_d3hot),
      .capability_bridge_link_disable     (bridge_link_disable),
      .capability_bridge_retrain          (bridge_retrain),
      .capability_bridge_ari_forwarding   (ari_forwarding),
      .capability_bridge_slot_power_enable(bridge_slot_power_enable),
      .capability_bridge_attention_led    (bridge_attention_led),
      .capability_bridge_power_led        (bridge_power_led),
      .capability_bridge_hotplug_interrupt(hotplug_interrupt),
      .capability_bridge_msi_enable       (msi_enable),
      .capability_bridge_msi_address      (bridge_msi_address),
      .capability_bridge_msi_data         (bridge_msi_data)
  );

  // Advanced Error Reporting
  pza_cfg_aer #(
      .PORT(PORT)
  ) u_aer (
      .clk                           (clk),
      .rst_n                         (rst_n),
      .bridge_aer_write              (request_bridge_write),
      .bridge_aer_read_index         (request_bridge_read_index),
      .aer_bridge_read_data          (aer_read_data),
      .link_error                    (link_error),
      .ingress_error                 (ingress_error),
      .ingress_header_log            (ingress_header_log),
      .bridge_aer_error_reporting    (error_reporting),
      .bridge_aer_serr_enable        (header_route.serr_enable),
      .aer_bridge_device_status_set  (device_status_set),
      .aer_bridge_parity_error       (parity_error),
      .aer_bridge_poisoned_completion(poisoned_completion),
      .aer_bridge_completer_abort    (signaled_abort),
      .aer_bridge_signal             (aer_signal)
  );

  assign bridge_request_read_data = header_read_data | capability_read_data | aer_read_data;

  // Set Status and Secondary Status bits
  // The upstream bridge's link is its primary side and a downstream bridge's
  // link its secondary side, so poisoned TLPs land in different registers.
  // Master Data Parity Error covers poisoned completions received and poisoned
  // requests sent on the link.
  always_comb begin
    status_set = '0;
    secondary_status_set = '0;
    status_set[14] = (aer_signal.fatal | aer_signal.nonfatal) & header_route.serr_enable;
    status_set[11] = !Upstream && signaled_abort;
    if (Upstream) begin
      status_set[15] = parity_error;
      status_set[8]  = (poisoned_completion | egress_bridge_poisoned_request) & parity_response;
    end else begin
      secondary_status_set[15] = parity_error;
      secondary_status_set[8]  = (poisoned_completion | egress_bridge_poisoned_request)
          & secondary_parity_response;
    end
    secondary_status_set[14] = ingress_system_error_message | message_bridge_system_error;
  end

  // Route fields
  // Routing sees the space and master enables as clear while in D3hot.
  always_comb begin
    bridge_route = header_route;
    bridge_route.ari_forwarding = ari_forwarding;
    bridge_route.max_payload_size = max_payload_size;
    if (bridge_d3hot) begin
      bridge_route.io_enable = 1'b0;
      bridge_route.memory_enable = 1'b0;
      bridge_route.bus_master_enable = 1'b0;
    end
  end

  assign bridge_err_signal = aer_signal;

  // Raise MSI on a rising interrupt condition and INTx as a level
  assign msi_interrupt = hotplug_interrupt && msi_enable;
  assign intx_pending = hotplug_interrupt && !msi_enable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      msi_interrupt_q <= 1'b0;
    end else if (config_reset || msi_interrupt != msi_interrupt_q) begin
      msi_interrupt_q <= !config_reset && msi_interrupt;
    end
  end

  assign bridge_msi_event = msi_interrupt && !msi_interrupt_q && bridge_route.bus_master_enable;
  assign bridge_intx = intx_pending && !interrupt_disable;

endmodule
