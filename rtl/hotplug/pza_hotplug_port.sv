// Port-down, containment and slot of one downstream port

module pza_hotplug_port
  import pza_pkg::*;
  import pza_hotplug_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic active,

    // Down causes
    input dl_state_e dl_state,
    input logic link_disable,
    input logic secondary_reset,
    input logic power_enable,
    input logic upstream_reset,
    input error_event_t error_event,

    // Containment controls
    input error_event_t contain_mask,
    input logic contain_trigger,
    input logic contain_release,

    // Slot sideband, asynchronous
    input logic slot_presence,
    input logic slot_attention_button,
    input logic slot_power_fault,

    // Drain handshake and tracker state
    input logic queues_empty,
    input logic egress_stopped,
    input logic tracker_lookup_idle,
    input logic tracker_sweep_done,
    input logic tracker_empty,

    // Port-down and requests to the PHY
    output logic port_down,
    output logic closed,
    output logic intx_clear,
    output logic sweep,
    output logic finished,
    output logic recovered,
    output logic link_disable_req,
    output logic hot_reset_req,

    // Status, events and errors
    output contain_status_t status,
    output logic contain_event,
    output logic surprise_down,
    output slot_event_t slot_event
);

  localparam int unsigned SettleWidth = $clog2(SETTLE_CYCLES + 1);

  // Registered inputs
  logic dl_active_q1;
  logic dl_active_q2;
  logic dl_inactive_q1;
  logic link_disable_q1;
  logic secondary_reset_q1;
  logic power_enable_q1;
  logic upstream_reset_q1;
  error_event_t error_q1;
  error_event_t mask_q1;
  logic trigger_q1;
  logic release_q1;
  logic queues_empty_q1;
  logic egress_stopped_q1;

  // Containment
  error_event_t error_hits;
  contain_cause_e trigger_cause;
  logic contained_q;
  contain_cause_e cause_q;
  logic contain_event_q;
  logic surprise_down_q;

  // Down handling
  down_state_e state_q;
  down_state_e state_next;
  logic [SettleWidth-1:0] settle_q;
  logic seen_inactive_q;
  logic down_cause;
  logic closed_cause;
  logic closed_q;
  logic intx_clear_q;
  logic disable_held_q;
  logic hot_reset_held_q;

  // Slot inputs after synchronization
  logic [2:0] slot_sync;
  logic [1:0] slot_prime_q;
  logic presence_q;
  logic attention_button_q;
  logic power_fault_q;
  slot_event_t slot_event_q;

  // Register the causes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dl_active_q1 <= 1'b0;
      dl_active_q2 <= 1'b0;
      dl_inactive_q1 <= 1'b1;
      link_disable_q1 <= 1'b0;
      secondary_reset_q1 <= 1'b0;
      power_enable_q1 <= 1'b0;
      upstream_reset_q1 <= 1'b0;
      error_q1 <= '0;
      mask_q1 <= '0;
      trigger_q1 <= 1'b0;
      release_q1 <= 1'b0;
      queues_empty_q1 <= 1'b0;
      egress_stopped_q1 <= 1'b0;
    end else begin
      dl_active_q1 <= active && dl_state == DL_ACTIVE;
      dl_active_q2 <= dl_active_q1;
      dl_inactive_q1 <= !active || dl_state == DL_INACTIVE;
      link_disable_q1 <= active && link_disable;
      secondary_reset_q1 <= active && secondary_reset;
      power_enable_q1 <= active && power_enable;
      upstream_reset_q1 <= active && upstream_reset;
      error_q1 <= active ? error_event : '0;
      mask_q1 <= contain_mask;
      trigger_q1 <= active && contain_trigger;
      release_q1 <= active && contain_release;
      queues_empty_q1 <= queues_empty;
      egress_stopped_q1 <= egress_stopped;
    end
  end

  // Detect a surprise down
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      surprise_down_q <= 1'b0;
    end else begin
      surprise_down_q <= dl_active_q2 && !dl_active_q1 && !link_disable_q1 && !secondary_reset_q1
          && !contained_q && !upstream_reset_q1 && !disable_held_q && !hot_reset_held_q
          && power_enable_q1;
    end
  end

  // Pick the trigger cause, software over surprise down over error
  always_comb begin
    error_hits = error_q1 & mask_q1;
    error_hits.surprise_down = (error_q1.surprise_down || surprise_down_q) && mask_q1.surprise_down;
    if (trigger_q1) begin
      trigger_cause = CONTAIN_CAUSE_SOFTWARE;
    end else if (error_hits.surprise_down) begin
      trigger_cause = CONTAIN_CAUSE_SURPRISE_DOWN;
    end else if (error_hits != '0) begin
      trigger_cause = CONTAIN_CAUSE_ERROR;
    end else begin
      trigger_cause = CONTAIN_CAUSE_NONE;
    end
  end

  // Hold containment until release; a trigger in the release cycle wins
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      contained_q <= 1'b0;
      cause_q <= CONTAIN_CAUSE_NONE;
      contain_event_q <= 1'b0;
    end else begin
      contain_event_q <= 1'b0;
      if (trigger_cause != CONTAIN_CAUSE_NONE && (!contained_q || release_q1)) begin
        contained_q <= 1'b1;
        cause_q <= trigger_cause;
        contain_event_q <= 1'b1;
      end else if (release_q1) begin
        contained_q <= 1'b0;
        cause_q <= CONTAIN_CAUSE_NONE;
      end
    end
  end

  // Run the down handling once per rise of port-down
  assign down_cause = !dl_active_q1 || link_disable_q1 || secondary_reset_q1 || contained_q;

  always_comb begin
    state_next = state_q;
    case (state_q)
      DOWN_IDLE: if (down_cause) state_next = DOWN_DRAIN;
      DOWN_DRAIN: begin
        if (settle_q == SettleWidth'(SETTLE_CYCLES) && queues_empty_q1 && egress_stopped_q1
            && tracker_lookup_idle) begin
          state_next = DOWN_SWEEP;
        end
      end
      DOWN_SWEEP: if (tracker_sweep_done) state_next = DOWN_DONE;
      default: if (active && seen_inactive_q && !down_cause) state_next = DOWN_IDLE;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DOWN_DONE;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (state_q == DOWN_IDLE) begin
      settle_q <= '0;
    end else if (state_q == DOWN_DRAIN && settle_q != SettleWidth'(SETTLE_CYCLES)) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_inactive_q <= 1'b1;
    end else if (state_q == DOWN_IDLE) begin
      seen_inactive_q <= 1'b0;
    end else if (dl_inactive_q1) begin
      seen_inactive_q <= 1'b1;
    end
  end

  // Close the ingress on the causes other than the link
  // A cause stays in force until the link has been seen down, so that a short Secondary Bus
  // Reset cannot let the old session's TLPs in. The link state itself is judged by the ingress.
  assign closed_cause = link_disable_q1 || secondary_reset_q1 || contained_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= 1'b0;
    end else if (closed_cause) begin
      closed_q <= 1'b1;
    end else if (dl_inactive_q1) begin
      closed_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      intx_clear_q <= 1'b0;
    end else begin
      intx_clear_q <= state_q == DOWN_IDLE && state_next == DOWN_DRAIN;
    end
  end

  // Hold each request to the PHY until the link has been DL_Inactive
  // A cause cleared before the PHY acts must not drop the request, because the port stays closed
  // until the link has been down and would otherwise never reopen.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disable_held_q <= 1'b0;
    end else if (contained_q || link_disable_q1) begin
      disable_held_q <= 1'b1;
    end else if (dl_inactive_q1) begin
      disable_held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hot_reset_held_q <= 1'b0;
    end else if (secondary_reset_q1) begin
      hot_reset_held_q <= 1'b1;
    end else if (dl_inactive_q1) begin
      hot_reset_held_q <= 1'b0;
    end
  end

  assign port_down = state_q != DOWN_IDLE;
  assign closed = closed_cause || closed_q;
  assign intx_clear = intx_clear_q;
  assign sweep = state_q == DOWN_SWEEP || state_q == DOWN_DONE;
  assign finished = state_q == DOWN_DONE;
  assign recovered = state_q == DOWN_DONE && seen_inactive_q;
  assign link_disable_req = contained_q || link_disable_q1 || disable_held_q;
  assign hot_reset_req = secondary_reset_q1 || upstream_reset_q1 || hot_reset_held_q;

  assign status = '{
          triggered: contained_q,
          cause: cause_q,
          quiet: state_q == DOWN_DONE && tracker_empty
      };
  assign contain_event = contain_event_q;
  assign surprise_down = surprise_down_q;

  // Synchronize the slot inputs
  pza_sync_2ff #(
      .WIDTH(3)
  ) u_slot_sync (
      .clk(clk),
      .rst_n(rst_n),
      .async_data({slot_presence, slot_attention_button, slot_power_fault}),
      .sync_data(slot_sync)
  );

  // Take the first synchronized sample as the reference, without events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_prime_q <= '0;
    end else if (slot_prime_q != 2'd3) begin
      slot_prime_q <= slot_prime_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      presence_q <= 1'b0;
      attention_button_q <= 1'b0;
      power_fault_q <= 1'b0;
    end else begin
      presence_q <= slot_sync[2];
      attention_button_q <= slot_sync[1];
      power_fault_q <= slot_sync[0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_event_q <= '0;
    end else if (!active) begin
      slot_event_q <= '0;
    end else begin
      slot_event_q.presence <= slot_sync[2];
      slot_event_q.presence_changed <= slot_prime_q == 2'd3 && slot_sync[2] != presence_q;
      slot_event_q.attention_button_pressed <= slot_prime_q == 2'd3 && slot_sync[1]
          && !attention_button_q;
      slot_event_q.power_fault_detected <= slot_prime_q == 2'd3 && slot_sync[0] && !power_fault_q;
      slot_event_q.dll_state_changed <= dl_active_q1 != dl_active_q2;
    end
  end

  assign slot_event = slot_event_q;

endmodule
