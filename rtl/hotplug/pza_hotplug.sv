// Hot-plug, port-down and containment

module pza_hotplug
  import pza_pkg::*;
  import pza_hotplug_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Down causes
    input dl_state_e [NUM_PORTS-1:0] link_dl_state,
    input port_mask_t phy_hotplug_link_up,
    input logic phy_hotplug_hot_reset,
    input port_mask_t cfg_hotplug_secondary_reset,
    input port_mask_t cfg_hotplug_link_disable,
    input port_mask_t cfg_hotplug_power_enable,
    input error_event_t [NUM_PORTS-1:0] link_error,
    input error_event_t [NUM_PORTS-1:0] ingress_error,

    // Slot sideband, asynchronous
    input logic [NUM_PORTS-1:0] hp_presence,
    input logic [NUM_PORTS-1:0] hp_attention_button,
    input logic [NUM_PORTS-1:0] hp_power_fault,

    // Port-down outputs
    output port_mask_t hotplug_port_down,
    output port_mask_t hotplug_ingress_closed,
    output port_mask_t hotplug_queue_drain,
    output logic hotplug_upstream_discard,
    output port_mask_t hotplug_queue_intx_clear,
    output logic hotplug_cfg_upstream_reset,
    output slot_event_t [NUM_PORTS-1:0] hotplug_cfg_slot_event,
    output port_mask_t hotplug_phy_link_disable_req,
    output port_mask_t hotplug_phy_hot_reset_req,

    // Drain progress: [ingress] mask of egresses with nothing queued
    input port_mask_t [NUM_PORTS-1:0] queue_hotplug_empty,
    input port_mask_t egress_hotplug_stopped,
    input port_mask_t ingress_hotplug_held,

    // Trackers of the downstream ports
    input port_mask_t egress_tracker_alloc_valid,
    input port_mask_t egress_tracker_release_valid,
    input cpl_info_t [NUM_PORTS-1:0] egress_tracker_info,
    input port_t [NUM_PORTS-1:0] egress_tracker_source,
    output logic [NUM_PORTS-1:0][8:0] tracker_egress_free_count,
    input port_mask_t ingress_tracker_cpl_valid,
    input logic [NUM_PORTS-1:0][15:0] ingress_tracker_cpl_requester_id,
    input logic [NUM_PORTS-1:0][9:0] ingress_tracker_cpl_tag,
    input port_mask_t ingress_tracker_cpl_last,
    input logic [NUM_PORTS-1:0][11:0] ingress_tracker_cpl_owed_bytes,
    input logic [NUM_PORTS-1:0][6:0] ingress_tracker_cpl_owed_address,
    output port_mask_t tracker_queue_valid,
    output cpl_gen_t [NUM_PORTS-1:0] tracker_queue_cpl,
    input port_mask_t queue_tracker_ready,
    input logic [NUM_PORTS-1:0][15:0] cfg_egress_completer_id,

    // Management controls and status
    input error_event_t [NUM_PORTS-1:0] mgmt_hotplug_contain_mask,
    input port_mask_t mgmt_hotplug_contain_trigger,
    input port_mask_t mgmt_hotplug_contain_release,
    input logic [15:0] mgmt_hotplug_tracker_timeout,
    output contain_status_t [NUM_PORTS-1:0] hotplug_mgmt_status,
    output port_mask_t hotplug_mgmt_contain_event,
    output port_mask_t hotplug_mgmt_tracker_timeout_event,

    // Errors the unit detects (surprise down, completer abort sent)
    output error_event_t [NUM_PORTS-1:0] hotplug_error
);

  port_mask_t active;

  // Epoch counter for age-out
  logic [EPOCH_CYCLES_W-1:0] epoch_cycle_q;
  logic [EPOCH_W-1:0] epoch_q;

  // Upstream port
  logic upstream_active_q1;
  logic upstream_active_q2;
  logic upstream_hot_reset_q1;
  logic upstream_cause;
  logic upstream_reset_q;
  logic upstream_reset_rise;
  logic discard_q;
  logic discard;
  port_mask_t propagate_q;
  port_mask_t handling;
  port_mask_t upstream_entries;

  // Downstream ports
  port_mask_t port_down;
  port_mask_t port_closed;
  port_mask_t port_recovered;
  port_mask_t port_finished;
  port_mask_t port_intx_clear;
  port_mask_t port_link_disable_req;
  port_mask_t port_hot_reset_req;
  port_mask_t port_contain_event;
  port_mask_t port_surprise_down;
  port_mask_t tracker_answer_sent;
  port_mask_t tracker_age_out;
  contain_status_t [NUM_PORTS-1:0] port_status;
  slot_event_t [NUM_PORTS-1:0] port_slot_event;
  logic [NUM_PORTS-1:0][8:0] tracker_free_count;
  port_mask_t tracker_answer_valid;
  cpl_gen_t [NUM_PORTS-1:0] tracker_answer;

  assign active = active_ports(lane_mode_normalize(strap_lane_mode));

  // Count epochs of 256 cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_cycle_q <= '0;
      epoch_q <= '0;
    end else begin
      epoch_cycle_q <= epoch_cycle_q + 1'b1;
      if (epoch_cycle_q == '1) begin
        epoch_q <= epoch_q + 1'b1;
      end
    end
  end

  // Follow the upstream link
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upstream_active_q1 <= 1'b0;
      upstream_active_q2 <= 1'b0;
      upstream_hot_reset_q1 <= 1'b0;
    end else begin
      upstream_active_q1 <= link_dl_state[UPSTREAM_PORT] == DL_ACTIVE;
      upstream_active_q2 <= upstream_active_q1;
      upstream_hot_reset_q1 <= phy_hotplug_hot_reset;
    end
  end

  assign upstream_cause = !upstream_active_q1 || upstream_hot_reset_q1;

  // Hold the upstream reset from DL_Down or hot reset until the link is back
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upstream_reset_q <= 1'b0;
    end else if (upstream_hot_reset_q1 || (upstream_active_q2 && !upstream_active_q1)) begin
      upstream_reset_q <= 1'b1;
    end else if (upstream_active_q1) begin
      upstream_reset_q <= 1'b0;
    end
  end

  assign upstream_reset_rise = !upstream_reset_q
      && (upstream_hot_reset_q1 || (upstream_active_q2 && !upstream_active_q1));

  // Keep each downstream hot reset until that port has been down and handled
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_propagate
    if (port == UPSTREAM_PORT) begin : g_upstream
      assign propagate_q[port] = 1'b0;
    end else begin : g_downstream
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          propagate_q[port] <= 1'b0;
        end else if (upstream_reset_rise) begin
          propagate_q[port] <= active[port];
        end else if (!upstream_reset_q && port_recovered[port]) begin
          propagate_q[port] <= 1'b0;
        end
      end
    end
  end

  // Discard toward port 0 until every downstream port has finished and the
  // upstream ingress has dropped what it took before the reset
  assign handling = port_down & ~port_finished & ~port_mask_t'(1 << UPSTREAM_PORT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      discard_q <= 1'b1;
    end else if (upstream_cause) begin
      discard_q <= 1'b1;
    end else if (!upstream_reset_q && propagate_q == '0 && handling == '0
        && upstream_entries == '0 && !ingress_hotplug_held[UPSTREAM_PORT]) begin
      discard_q <= 1'b0;
    end
  end

  assign discard = discard_q || upstream_cause;

  // Downstream ports and their trackers
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    if (port == UPSTREAM_PORT) begin : g_upstream
      assign port_down[port] = upstream_cause;
      assign port_closed[port] = upstream_hot_reset_q1;
      assign port_recovered[port] = 1'b0;
      assign port_finished[port] = 1'b0;
      assign port_intx_clear[port] = 1'b0;
      assign port_link_disable_req[port] = 1'b0;
      assign port_hot_reset_req[port] = 1'b0;
      assign port_contain_event[port] = 1'b0;
      assign port_surprise_down[port] = 1'b0;
      assign port_status[port] = '0;
      assign port_slot_event[port] = '0;
      assign tracker_free_count[port] = '0;
      assign tracker_answer_valid[port] = 1'b0;
      assign tracker_answer[port] = '0;
      assign tracker_answer_sent[port] = 1'b0;
      assign tracker_age_out[port] = 1'b0;
      assign upstream_entries[port] = 1'b0;
    end else begin : g_downstream
      logic queues_empty;
      logic sweep;
      logic tracker_lookup_idle;
      logic tracker_sweep_done;
      logic tracker_empty;
      error_event_t error_event;

      // Gather what every active ingress still holds for this port
      always_comb begin
        queues_empty = 1'b1;
        for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
          if (active[ingress] && !queue_hotplug_empty[ingress][port]) queues_empty = 1'b0;
        end
      end

      always_comb begin
        error_event = link_error[port] | ingress_error[port];
        error_event.completer_abort = error_event.completer_abort || tracker_answer_sent[port];
      end

      pza_hotplug_port u_port (
          .clk(clk),
          .rst_n(rst_n),
          .active(active[port]),
          .dl_state(link_dl_state[port]),
          .link_disable(cfg_hotplug_link_disable[port]),
          .secondary_reset(cfg_hotplug_secondary_reset[port]),
          .power_enable(cfg_hotplug_power_enable[port]),
          .upstream_reset(upstream_reset_q || propagate_q[port]),
          .error_event(error_event),
          .contain_mask(mgmt_hotplug_contain_mask[port]),
          .contain_trigger(mgmt_hotplug_contain_trigger[port]),
          .contain_release(mgmt_hotplug_contain_release[port]),
          .slot_presence(hp_presence[port]),
          .slot_attention_button(hp_attention_button[port]),
          .slot_power_fault(hp_power_fault[port]),
          .queues_empty(queues_empty),
          .egress_stopped(egress_hotplug_stopped[port]),
          .tracker_lookup_idle(tracker_lookup_idle),
          .tracker_sweep_done(tracker_sweep_done),
          .tracker_empty(tracker_empty),
          .port_down(port_down[port]),
          .closed(port_closed[port]),
          .intx_clear(port_intx_clear[port]),
          .sweep(sweep),
          .finished(port_finished[port]),
          .recovered(port_recovered[port]),
          .link_disable_req(port_link_disable_req[port]),
          .hot_reset_req(port_hot_reset_req[port]),
          .status(port_status[port]),
          .contain_event(port_contain_event[port]),
          .surprise_down(port_surprise_down[port]),
          .slot_event(port_slot_event[port])
      );

      pza_hotplug_tracker u_tracker (
          .clk(clk),
          .rst_n(rst_n),
          .alloc_valid(egress_tracker_alloc_valid[port]),
          .alloc_info(egress_tracker_info[port]),
          .alloc_source(egress_tracker_source[port]),
          .release_valid(egress_tracker_release_valid[port]),
          .free_count(tracker_free_count[port]),
          .cpl_valid(ingress_tracker_cpl_valid[port]),
          .cpl_requester_id(ingress_tracker_cpl_requester_id[port]),
          .cpl_tag(ingress_tracker_cpl_tag[port]),
          .cpl_last(ingress_tracker_cpl_last[port]),
          .cpl_owed_bytes(ingress_tracker_cpl_owed_bytes[port]),
          .cpl_owed_address(ingress_tracker_cpl_owed_address[port]),
          .sweep(sweep),
          .upstream_discard(discard),
          .timeout(mgmt_hotplug_tracker_timeout),
          .epoch(epoch_q),
          .completer_id(cfg_egress_completer_id[port]),
          .answer_valid(tracker_answer_valid[port]),
          .answer(tracker_answer[port]),
          .answer_ready(queue_tracker_ready[port]),
          .answer_sent(tracker_answer_sent[port]),
          .age_out(tracker_age_out[port]),
          .lookup_idle(tracker_lookup_idle),
          .empty(tracker_empty),
          .sweep_done(tracker_sweep_done),
          .upstream_pending(upstream_entries[port])
      );
    end
  end

  // Port 0 has no slot, tracker or containment, and link state comes from the link layer.
  // Only the ingress of port 0 reports held headers.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_upstream_inputs;
  assign unused_upstream_inputs = ^{
    phy_hotplug_link_up,
    cfg_hotplug_secondary_reset[UPSTREAM_PORT],
    cfg_hotplug_link_disable[UPSTREAM_PORT],
    cfg_hotplug_power_enable[UPSTREAM_PORT],
    link_error[UPSTREAM_PORT],
    ingress_error[UPSTREAM_PORT],
    hp_presence[UPSTREAM_PORT],
    hp_attention_button[UPSTREAM_PORT],
    hp_power_fault[UPSTREAM_PORT],
    egress_hotplug_stopped[UPSTREAM_PORT],
    ingress_hotplug_held[NUM_PORTS-1:1],
    egress_tracker_alloc_valid[UPSTREAM_PORT],
    egress_tracker_release_valid[UPSTREAM_PORT],
    egress_tracker_info[UPSTREAM_PORT],
    egress_tracker_source[UPSTREAM_PORT],
    ingress_tracker_cpl_valid[UPSTREAM_PORT],
    ingress_tracker_cpl_requester_id[UPSTREAM_PORT],
    ingress_tracker_cpl_tag[UPSTREAM_PORT],
    ingress_tracker_cpl_last[UPSTREAM_PORT],
    ingress_tracker_cpl_owed_bytes[UPSTREAM_PORT],
    ingress_tracker_cpl_owed_address[UPSTREAM_PORT],
    queue_tracker_ready[UPSTREAM_PORT],
    cfg_egress_completer_id[UPSTREAM_PORT],
    mgmt_hotplug_contain_mask[UPSTREAM_PORT],
    mgmt_hotplug_contain_trigger[UPSTREAM_PORT],
    mgmt_hotplug_contain_release[UPSTREAM_PORT],
    port_recovered[UPSTREAM_PORT]
  };
  /* verilator lint_on UNUSEDSIGNAL */

  // Drive the outputs
  assign hotplug_port_down = port_down;
  assign hotplug_ingress_closed = port_closed;
  assign hotplug_queue_drain = {port_down[NUM_PORTS-1:1], discard};
  assign hotplug_upstream_discard = discard;
  assign hotplug_queue_intx_clear = port_intx_clear;
  assign hotplug_cfg_upstream_reset = upstream_reset_q;
  assign hotplug_cfg_slot_event = port_slot_event;
  assign hotplug_phy_link_disable_req = port_link_disable_req;
  assign hotplug_phy_hot_reset_req = port_hot_reset_req;
  assign tracker_egress_free_count = tracker_free_count;
  assign tracker_queue_valid = tracker_answer_valid;
  assign tracker_queue_cpl = tracker_answer;
  assign hotplug_mgmt_status = port_status;
  assign hotplug_mgmt_contain_event = port_contain_event;
  assign hotplug_mgmt_tracker_timeout_event = tracker_age_out;

  always_comb begin
    hotplug_error = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      hotplug_error[port].surprise_down   = port_surprise_down[port];
      hotplug_error[port].completer_abort = tracker_answer_sent[port];
    end
  end

endmodule
