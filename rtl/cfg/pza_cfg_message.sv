// Messages consumed and originated by the switch

module pza_cfg_message
  import pza_pkg::*;
  import pza_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic config_reset,
    input port_mask_t strap_active,

    // Messages consumed by the switch, per ingress
    input port_mask_t ingress_msg_valid,
    input tlp_hdr_t [NUM_PORTS-1:0] ingress_msg_hdr,
    // Only Set_Slot_Power_Limit from the root carries data the switch reads.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_PORTS-1:0][DW_BITS-1:0] ingress_msg_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output port_mask_t msg_ingress_ready,

    // PME_Turn_Off copies and port state
    input port_mask_t egress_cfg_pme_turn_off_sent,
    input port_mask_t hotplug_port_down,
    /* verilator lint_off UNUSEDSIGNAL */
    input dl_state_e [NUM_PORTS-1:0] link_dl_state,
    /* verilator lint_on UNUSEDSIGNAL */

    // Bridge state
    // The upstream port sends no Set_Slot_Power_Limit, so its entries are unread.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [NUM_PORTS-1:0][15:0] bridge_message_id,
    /* verilator lint_on UNUSEDSIGNAL */

    // Captured Slot Power Limit of the upstream bridge
    output logic message_bridge_power_limit_valid,
    output logic [7:0] message_bridge_power_limit_value,
    output logic [1:0] message_bridge_power_limit_scale,

    // PME_TO_Ack toward the root
    output logic message_upstream_pme_ack,

    // Set_Slot_Power_Limit toward the downstream egresses
    output port_mask_t message_egress_valid,
    output local_tlp_t [NUM_PORTS-1:0] message_egress_tlp,
    /* verilator lint_off UNUSEDSIGNAL */
    input port_mask_t egress_message_ready
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam port_mask_t DownstreamMask = ~port_mask_t'(1);

  port_mask_t received_q;
  logic [NUM_PORTS-1:0][7:0] code_q;
  logic [7:0] power_value_q;
  logic [1:0] power_scale_q;
  port_mask_t turn_off;
  port_mask_t turn_off_ack;
  port_mask_t power_limit;
  logic gather_q;
  port_mask_t waiting_q;
  port_mask_t waiting_start;
  port_mask_t waiting_next;
  logic gather_start;
  logic gather_done;

  port_mask_t ready_q;

  // Take every message once out of reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else if (ready_q != '1) begin
      ready_q <= '1;
    end
  end

  assign msg_ingress_ready = ready_q;

  // Register incoming messages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      received_q <= '0;
    end else begin
      received_q <= ingress_msg_valid & ready_q;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_receive
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        code_q[port] <= '0;
      end else if (ingress_msg_valid[port]) begin
        code_q[port] <= hdr_message_code(ingress_msg_hdr[port]);
      end
    end

    assign turn_off[port] = received_q[port] && code_q[port] == MSG_PME_TURN_OFF;
    assign turn_off_ack[port] = received_q[port] && code_q[port] == MSG_PME_TO_ACK;
    assign power_limit[port] = received_q[port] && code_q[port] == MSG_SET_SLOT_POWER_LIMIT;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_value_q <= '0;
      power_scale_q <= '0;
    end else if (ingress_msg_valid[UPSTREAM_PORT]) begin
      power_value_q <= ingress_msg_data[UPSTREAM_PORT][31:24];
      power_scale_q <= ingress_msg_data[UPSTREAM_PORT][17:16];
    end
  end

  // Capture Set_Slot_Power_Limit received from the root
  assign message_bridge_power_limit_valid = power_limit[UPSTREAM_PORT];
  assign message_bridge_power_limit_value = power_value_q;
  assign message_bridge_power_limit_scale = power_scale_q;

  // Gather PME_TO_Ack
  // The set starts as the downstream ports that are up, takes in any port
  // that still sends a copy, and loses a port on its ack or when it goes down.
  assign gather_start = turn_off[UPSTREAM_PORT];

  assign waiting_start = gather_start ? strap_active & ~hotplug_port_down & DownstreamMask :
      gather_q ? waiting_q | (egress_cfg_pme_turn_off_sent & DownstreamMask) : '0;
  assign waiting_next = waiting_start & ~(turn_off_ack & DownstreamMask) & ~hotplug_port_down;

  assign gather_done = gather_q && !gather_start && waiting_q == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_q  <= 1'b0;
      waiting_q <= '0;
    end else if (config_reset || gather_start || gather_q) begin
      gather_q  <= !config_reset && (gather_start || !gather_done);
      waiting_q <= config_reset ? '0 : waiting_next;
    end
  end

  assign message_upstream_pme_ack = gather_done && !config_reset;

  // Send Set_Slot_Power_Limit when a downstream link comes up
  for (genvar port = 1; port < NUM_PORTS; port++) begin : g_power_limit
    logic link_active_q;
    logic send;
    logic valid_q;
    local_tlp_t tlp_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_active_q <= 1'b0;
      end else begin
        link_active_q <= link_dl_state[port] == DL_ACTIVE;
      end
    end

    assign send = link_dl_state[port] == DL_ACTIVE && !link_active_q && strap_active[port] &&
        !config_reset;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else if (send || egress_message_ready[port]) begin
        valid_q <= send || (valid_q && !egress_message_ready[port]);
      end
    end

    // Load only while the output is free, so an offered TLP never changes
    always_ff @(posedge clk) begin
      if (send && !(valid_q && !egress_message_ready[port])) begin
        tlp_q.hdr <= message_hdr(
            bridge_message_id[port], MSG_ROUTE_LOCAL, MSG_SET_SLOT_POWER_LIMIT, 1'b1
        );
        tlp_q.data <= {SLOT_POWER_VALUE, 6'h00, SLOT_POWER_SCALE, 16'h0000};
      end
    end

    assign message_egress_valid[port] = valid_q;
    assign message_egress_tlp[port]   = tlp_q;
  end

  assign message_egress_valid[UPSTREAM_PORT] = 1'b0;
  assign message_egress_tlp[UPSTREAM_PORT]   = '0;

endmodule
