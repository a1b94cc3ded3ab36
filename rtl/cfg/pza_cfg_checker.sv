// Configuration unit checker

module pza_cfg_checker
  import pza_pkg::*;
  import pza_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,
    input logic hotplug_cfg_upstream_reset,
    input logic ingress_cfg_valid,
    input logic cfg_ingress_ready,
    input logic cfg_ingress_done,
    input logic request_upstream_valid,
    input logic upstream_request_ready,
    input port_mask_t cfg_egress_valid,
    input local_tlp_t [NUM_PORTS-1:0] cfg_egress_tlp,
    input port_mask_t egress_cfg_ready,
    input port_mask_t msg_ingress_ready,
    input port_mask_t cfg_phy_retrain_req,
    input port_mask_t cfg_hotplug_secondary_reset,
    input port_mask_t cfg_hotplug_link_disable,
    input port_mask_t cfg_slot_power_enable,
    input reg_write_t [NUM_PORTS-1:0] request_bridge_write,
    input port_mask_t bridge_secondary_reset,
    input route_table_t cfg_route_table,
    input logic gather,
    input port_mask_t gather_waiting,
    input logic pme_ack,
    input logic [3:0] intx_sent,
    input logic upstream_reset_q
);

  port_mask_t active;
  logic accept;
  logic completion;
  logic [1:0] commit_pending_q;
  logic [1:0] completion_pending_q;
  logic write_any;
  logic [1:0] route_cause_q;

  assign active = active_ports(strap_lane_mode);
  assign accept = ingress_cfg_valid && cfg_ingress_ready;
  assign completion = request_upstream_valid && upstream_request_ready;
  assign write_any = request_bridge_write[0].valid || request_bridge_write[1].valid ||
      request_bridge_write[2].valid || request_bridge_write[3].valid ||
      request_bridge_write[4].valid || request_bridge_write[5].valid ||
      request_bridge_write[6].valid || request_bridge_write[7].valid ||
      request_bridge_write[8].valid;

  // Remember the causes of routing changes over two cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      route_cause_q <= '0;
    end else begin
      route_cause_q <= {
        route_cause_q[0], write_any || upstream_reset_q || bridge_secondary_reset[UPSTREAM_PORT]
      };
    end
  end

  // Count requests between accept, commit and completion
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_pending_q <= '0;
      completion_pending_q <= '0;
    end else begin
      commit_pending_q <= commit_pending_q + 2'(accept) - 2'(cfg_ingress_done);
      completion_pending_q <= completion_pending_q + 2'(accept) - 2'(completion);
    end
  end

  // Serve one request at a time, each with one commit and one completion
  a_no_accept_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n)
      hotplug_cfg_upstream_reset |-> !cfg_ingress_ready);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> commit_pending_q == '0 && completion_pending_q == '0);

  a_done_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_ingress_done |-> commit_pending_q == 2'd1);

  a_completion_follows_accept :
  assert property (@(posedge clk) disable iff (!rst_n) completion |-> completion_pending_q == 2'd1);

  a_completion_after_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      completion |-> commit_pending_q == '0 || cfg_ingress_done);

  // Hold offered TLPs until taken
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_egress
    a_egress_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_egress_valid[port] && !egress_cfg_ready[port] |=>
        cfg_egress_valid[port] && $stable(
        cfg_egress_tlp[port]
    ));

    a_retrain_pulse :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_phy_retrain_req[port] |=> !cfg_phy_retrain_req[port]);
  end

  a_completion_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_upstream_valid && !upstream_request_ready |=> request_upstream_valid);

  // Messages are always taken
  a_messages_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> msg_ingress_ready == '1);

  // Port controls only on active downstream ports
  a_controls_active :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((cfg_hotplug_secondary_reset | cfg_hotplug_link_disable | cfg_slot_power_enable |
        cfg_phy_retrain_req) & ~(active & ~port_mask_t'(1))) == '0);

  // Routing changes only after a write or a reset
  a_route_changes_by_write :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      cfg_route_table
  ) |-> route_cause_q != '0);

  // Keep the PME_TO_Ack gather set to active downstream ports, one answer per gather
  a_gather_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gather_waiting & ~(active & ~port_mask_t'(1))) == '0);

  a_gather_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n) !gather |-> gather_waiting == '0);

  a_ack_when_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pme_ack |-> gather && gather_waiting == '0);

  a_ack_ends_gather :
  assert property (@(posedge clk) disable iff (!rst_n) pme_ack |=> !gather);

  // Forget every INTx wire on an upstream reset, without messages
  a_intx_reset :
  assert property (@(posedge clk) disable iff (!rst_n) upstream_reset_q |=> intx_sent == '0);

endmodule

bind pza_cfg pza_cfg_checker u_cfg_checker (
    .clk                        (clk),
    .rst_n                      (rst_n),
    .strap_lane_mode            (strap_lane_mode),
    .hotplug_cfg_upstream_reset (hotplug_cfg_upstream_reset),
    .ingress_cfg_valid          (ingress_cfg_valid),
    .cfg_ingress_ready          (cfg_ingress_ready),
    .cfg_ingress_done           (cfg_ingress_done),
    .request_upstream_valid     (request_upstream_valid),
    .upstream_request_ready     (upstream_request_ready),
    .cfg_egress_valid           (cfg_egress_valid),
    .cfg_egress_tlp             (cfg_egress_tlp),
    .egress_cfg_ready           (egress_cfg_ready),
    .msg_ingress_ready          (msg_ingress_ready),
    .cfg_phy_retrain_req        (cfg_phy_retrain_req),
    .cfg_hotplug_secondary_reset(cfg_hotplug_secondary_reset),
    .cfg_hotplug_link_disable   (cfg_hotplug_link_disable),
    .cfg_slot_power_enable      (cfg_slot_power_enable),
    .request_bridge_write       (request_bridge_write),
    .bridge_secondary_reset     (bridge_secondary_reset),
    .cfg_route_table            (cfg_route_table),
    .gather                     (u_message.gather_q),
    .gather_waiting             (u_message.waiting_q),
    .pme_ack                    (message_upstream_pme_ack),
    .intx_sent                  (u_upstream.intx_sent_q),
    .upstream_reset_q           (upstream_reset_q)
);
