// Management register block

module pza_mgmt
  import pza_pkg::*;
  import pza_mgmt_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // APB slave on pclk
    input logic pclk,
    input logic presetn,
    input logic apb_psel,
    input logic apb_penable,
    input logic apb_pwrite,
    input logic [11:0] apb_paddr,
    input logic [31:0] apb_pwdata,
    input logic [3:0] apb_pstrb,
    output logic [31:0] apb_prdata,
    output logic apb_pready,
    output logic apb_pslverr,

    // Counter and error events per port
    input count_event_t [NUM_PORTS-1:0] ingress_count,
    input count_event_t [NUM_PORTS-1:0] egress_count,
    input error_event_t [NUM_PORTS-1:0] link_error,
    input link_error_count_t [NUM_PORTS-1:0] link_error_count,
    input error_event_t [NUM_PORTS-1:0] ingress_error,
    input error_event_t [NUM_PORTS-1:0] hotplug_error,
    input error_event_t [NUM_PORTS-1:0] cfg_error,

    // Containment and routing controls
    output error_event_t [NUM_PORTS-1:0] mgmt_hotplug_contain_mask,
    output port_mask_t mgmt_hotplug_contain_trigger,
    output port_mask_t mgmt_hotplug_contain_release,
    output logic [15:0] mgmt_hotplug_tracker_timeout,
    output logic [NUM_PORTS-1:0][NUM_PORTS-1:0] mgmt_route_p2p_allow,
    input contain_status_t [NUM_PORTS-1:0] hotplug_mgmt_status,
    input port_mask_t hotplug_mgmt_contain_event,
    input port_mask_t hotplug_mgmt_tracker_timeout_event,

    // Management interrupt, level
    output logic mgmt_irq
);

  logic request_valid;
  mgmt_request_t request;
  logic response_valid;
  mgmt_response_t response;

  // APB side on pclk
  pza_mgmt_apb u_apb (
      .pclk(pclk),
      .presetn(presetn),
      .core_rst_n(rst_n),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .request_valid(request_valid),
      .request(request),
      .response_valid(response_valid),
      .response(response)
  );

  // Registers and counters on clk
  pza_mgmt_regs u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(strap_lane_mode),
      .request_valid(request_valid),
      .request(request),
      .response_valid(response_valid),
      .response(response),
      .ingress_count(ingress_count),
      .egress_count(egress_count),
      .link_error(link_error),
      .link_error_count(link_error_count),
      .ingress_error(ingress_error),
      .hotplug_error(hotplug_error),
      .cfg_error(cfg_error),
      .contain_mask(mgmt_hotplug_contain_mask),
      .contain_trigger(mgmt_hotplug_contain_trigger),
      .contain_release(mgmt_hotplug_contain_release),
      .tracker_timeout(mgmt_hotplug_tracker_timeout),
      .p2p_allow(mgmt_route_p2p_allow),
      .contain_status(hotplug_mgmt_status),
      .contain_event(hotplug_mgmt_contain_event),
      .tracker_timeout_event(hotplug_mgmt_tracker_timeout_event),
      .irq(mgmt_irq)
  );

endmodule
