// Hot-plug unit checker

module pza_hotplug_checker
  import pza_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input port_mask_t active,
    input dl_state_e [NUM_PORTS-1:0] link_dl_state,
    input port_mask_t hotplug_port_down,
    input port_mask_t hotplug_queue_drain,
    input logic hotplug_upstream_discard,
    input port_mask_t hotplug_queue_intx_clear,
    input port_mask_t hotplug_phy_link_disable_req,
    input port_mask_t hotplug_phy_hot_reset_req,
    input port_mask_t tracker_queue_valid,
    input logic [NUM_PORTS-1:1] queue_tracker_ready,
    input cpl_gen_t [NUM_PORTS-1:1] tracker_queue_cpl,
    input contain_status_t [NUM_PORTS-1:0] hotplug_mgmt_status,
    input error_event_t [NUM_PORTS-1:0] hotplug_error,
    input logic [NUM_PORTS-1:1][8:0] tracker_egress_free_count
);

  for (genvar port = 1; port < NUM_PORTS; port++) begin : g_port
    // Drain follows port-down, and each rise clears the INTx sources once
    a_drain_is_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        hotplug_queue_drain[port] == hotplug_port_down[port]);

    a_intx_clear_on_rise :
    assert property (@(posedge clk) disable iff (!rst_n)
        hotplug_queue_intx_clear[port] == (hotplug_port_down[port]
        && !$past(
        hotplug_port_down[port]
    )));

    // A port comes up only on a live link, and never with containment in force
    a_up_on_active_link :
    assert property (@(posedge clk) disable iff (!rst_n) $fell(
        hotplug_port_down[port]
    ) |-> $past(
        link_dl_state[port], 2
    ) == DL_ACTIVE);

    a_up_not_contained :
    assert property (@(posedge clk) disable iff (!rst_n)
        !hotplug_port_down[port] |-> !hotplug_mgmt_status[port].triggered
        || !$past(
        hotplug_mgmt_status[port].triggered
    ));

    a_contained_disables_link :
    assert property (@(posedge clk) disable iff (!rst_n)
        hotplug_mgmt_status[port].triggered |-> hotplug_phy_link_disable_req[port]);

    a_quiet_is_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        hotplug_mgmt_status[port].quiet |-> hotplug_port_down[port]);

    // Completer aborts leave only while the port is down, and are held until taken
    a_answer_while_down :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracker_queue_valid[port] |-> hotplug_port_down[port]);

    a_answer_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracker_queue_valid[port] && !queue_tracker_ready[port] |=> tracker_queue_valid[port]
        && $stable(
        tracker_queue_cpl[port]
    ));

    // Unused ports stay down and request nothing
    a_unused_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        !active[port] |-> hotplug_port_down[port] && !hotplug_phy_link_disable_req[port]
        && !hotplug_phy_hot_reset_req[port] && !hotplug_mgmt_status[port].triggered);

    a_free_count_bound :
    assert property (@(posedge clk) disable iff (!rst_n) tracker_egress_free_count[port] <= 9'd256);
  end

  // Port 0 has no slot, tracker or containment
  a_upstream_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !hotplug_queue_intx_clear[UPSTREAM_PORT] && !hotplug_phy_link_disable_req[UPSTREAM_PORT]
      && !hotplug_phy_hot_reset_req[UPSTREAM_PORT] && !tracker_queue_valid[UPSTREAM_PORT]
      && hotplug_mgmt_status[UPSTREAM_PORT] == '0);

  a_upstream_drain :
  assert property (@(posedge clk) disable iff (!rst_n)
      hotplug_queue_drain[UPSTREAM_PORT] == hotplug_upstream_discard);

  a_upstream_active :
  assert property (@(posedge clk) disable iff (!rst_n) active[UPSTREAM_PORT]);

  a_upstream_down_follows_link :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      link_dl_state[UPSTREAM_PORT]
  ) != DL_ACTIVE |-> hotplug_port_down[UPSTREAM_PORT]);

  a_discard_while_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      hotplug_port_down[UPSTREAM_PORT] |-> hotplug_upstream_discard);

  // Only Surprise Down and Completer Abort are reported
  error_event_t reported_kinds;

  always_comb begin
    reported_kinds = '0;
    reported_kinds.surprise_down = 1'b1;
    reported_kinds.completer_abort = 1'b1;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_error
    a_error_kinds :
    assert property (@(posedge clk) disable iff (!rst_n)
        (hotplug_error[port] & ~reported_kinds) == '0);
  end

  // Containment causes and a full tracker
  logic contained_by_error;
  logic contained_by_surprise_down;
  logic contained_by_software;
  logic tracker_full;

  always_comb begin
    contained_by_error = 1'b0;
    contained_by_surprise_down = 1'b0;
    contained_by_software = 1'b0;
    tracker_full = 1'b0;
    for (int port = 1; port < NUM_PORTS; port++) begin
      contained_by_error |= hotplug_mgmt_status[port].triggered &&
          hotplug_mgmt_status[port].cause == CONTAIN_CAUSE_ERROR;
      contained_by_surprise_down |= hotplug_mgmt_status[port].triggered &&
          hotplug_mgmt_status[port].cause == CONTAIN_CAUSE_SURPRISE_DOWN;
      contained_by_software |= hotplug_mgmt_status[port].triggered &&
          hotplug_mgmt_status[port].cause == CONTAIN_CAUSE_SOFTWARE;
      tracker_full |= active[port] && tracker_egress_free_count[port] == '0;
    end
  end

  c_contained_by_error :
  cover property (@(posedge clk) disable iff (!rst_n) contained_by_error);
  c_contained_by_surprise_down :
  cover property (@(posedge clk) disable iff (!rst_n) contained_by_surprise_down);
  c_contained_by_software :
  cover property (@(posedge clk) disable iff (!rst_n) contained_by_software);
  c_tracker_full :
  cover property (@(posedge clk) disable iff (!rst_n) tracker_full);

endmodule

bind pza_hotplug pza_hotplug_checker u_checker (
    .clk(clk),
    .rst_n(rst_n),
    .active(active),
    .link_dl_state(link_dl_state),
    .hotplug_port_down(hotplug_port_down),
    .hotplug_queue_drain(hotplug_queue_drain),
    .hotplug_upstream_discard(hotplug_upstream_discard),
    .hotplug_queue_intx_clear(hotplug_queue_intx_clear),
    .hotplug_phy_link_disable_req(hotplug_phy_link_disable_req),
    .hotplug_phy_hot_reset_req(hotplug_phy_hot_reset_req),
    .tracker_queue_valid(tracker_queue_valid),
    .queue_tracker_ready(queue_tracker_ready[NUM_PORTS-1:1]),
    .tracker_queue_cpl(tracker_queue_cpl[NUM_PORTS-1:1]),
    .hotplug_mgmt_status(hotplug_mgmt_status),
    .hotplug_error(hotplug_error),
    .tracker_egress_free_count(tracker_egress_free_count[NUM_PORTS-1:1])
);
