// Data link layer

module pza_link
  import pza_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned DW = slot_dw(SLOT),
    parameter int unsigned QUADS = slot_quads(SLOT),
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned DW_INDEX_W = $clog2(DW)
) (
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // PHY receive stream
    input logic phy_link_rx_valid,
    input logic [BITS-1:0] phy_link_rx_data,
    input logic [DW-1:0] phy_link_rx_tlp_start,
    input logic [DW-1:0] phy_link_rx_dllp_start,
    input logic [DW-1:0] phy_link_rx_end,
    input logic [DW-1:0] phy_link_rx_bad_end,

    // PHY transmit stream
    output logic link_phy_tx_valid,
    output logic [BITS-1:0] link_phy_tx_data,
    output logic [DW-1:0] link_phy_tx_tlp_start,
    output logic [DW-1:0] link_phy_tx_dllp_start,
    output logic [DW-1:0] link_phy_tx_end,
    output logic [DW-1:0] link_phy_tx_bad_end,
    input logic phy_link_tx_ready,

    // PHY status and requests
    input logic phy_link_up,
    input link_width_t phy_link_width,
    input link_rate_t phy_link_rate,
    output logic link_phy_retrain_req,

    // Max_Payload_Size of the port's bridge
    input logic [2:0] cfg_link_max_payload_size,

    // Replay buffer banks of the port's quads
    output replay_mem_req_t [QUADS-1:0] link_replay_mem_req,
    input logic [QUADS-1:0][REPLAY_ROW_BITS-1:0] replay_link_mem_rdata,

    // Received TLPs toward the ingress, sequence DW and LCRC removed
    output logic link_ingress_valid,
    output logic [BITS-1:0] link_ingress_data,
    output logic [DW-1:0] link_ingress_dw_valid,
    output logic [DW-1:0] link_ingress_start,
    output logic [DW-1:0] link_ingress_end,
    output logic [DW-1:0] link_ingress_end_good,

    // Credits this port advertises
    input fc_credit_set_t ingress_link_fc_init,
    input fc_credit_set_t ingress_link_fc_allocated,
    output logic link_ingress_fc_scaled,

    // Partner credit limits
    output fc_credit_set_t link_egress_fc_limit,
    output logic link_egress_fc_valid,
    input fc_credit_set_t egress_link_fc_room,

    // TLPs to transmit, two free DWs between packed TLPs
    input logic egress_link_valid,
    input logic [BITS-1:0] egress_link_data,
    input logic egress_link_start,
    input logic [DW_INDEX_W-1:0] egress_link_start_dw,
    input logic egress_link_end,
    input logic [DW_INDEX_W-1:0] egress_link_end_dw,
    input logic egress_link_bad_end,
    input logic egress_link_close,
    input logic egress_link_close_bad,
    output logic link_egress_ready,
    output logic link_egress_pack,
    input logic egress_link_pending,

    // State, power management and errors
    input logic cfg_link_d3hot,
    output dl_state_e link_dl_state,
    output logic link_l1_active,
    output error_event_t link_error,
    output link_error_count_t link_error_count
);

  localparam int unsigned ACTIVE_COPIES = 3;
  localparam int unsigned COPY_RX = 0;
  localparam int unsigned COPY_TX = 1;
  localparam int unsigned COPY_PACK = 2;
  localparam int unsigned LINK_UP_COPIES = 4;
  localparam int unsigned COPY_FC = 3;
  localparam link_rate_t RATE_TOP = 3'd5;

  logic [5:0] lane_dw;
  logic [LINK_UP_COPIES-1:0] link_up_copy_q;
  link_width_t link_width_q;
  link_rate_t link_rate_q;
  logic [2:0] max_payload_size_q;
  fc_credit_set_t fc_init_q;
  fc_credit_set_t fc_allocated_q;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic dl_active;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dl_active_next;
  logic dl_up_next;
  logic [ACTIVE_COPIES-1:0] copy_next;
  logic [ACTIVE_COPIES-1:0] dl_active_copy_q;
  logic block_new;
  logic [9:0] ack_coalesce_cycles;
  logic [15:0] replay_timer_limit;
  logic trained_slow_q;
  logic [3:0] slot_shift_q;

  // Register the PHY status and the ingress credits at the input
  // Every stage clears on link-down, so phy_link_up is taken into one register per unit and the
  // link layer follows it a cycle later. Driving the clears from the port missed timing.
  for (genvar copy = 0; copy < LINK_UP_COPIES; copy++) begin : g_link_up_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_up_copy_q[copy] <= 1'b0;
      end else begin
        link_up_copy_q[copy] <= phy_link_up;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_width_q <= '0;
      link_rate_q <= '0;
      max_payload_size_q <= '0;
      fc_init_q <= '0;
      fc_allocated_q <= '0;
    end else begin
      link_width_q <= phy_link_width;
      link_rate_q <= phy_link_rate;
      max_payload_size_q <= cfg_link_max_payload_size;
      fc_init_q <= ingress_link_fc_init;
      fc_allocated_q <= ingress_link_fc_allocated;
    end
  end

  // Register DL_Active once per unit
  // The receive copy holds DL_Up instead, because TLPs are taken from FC_INIT2 on. The keep
  // attribute stops synthesis from merging the transmit and packer copies, because one shared
  // register drove too wide a fan-out to meet timing.
  always_comb begin
    copy_next = {ACTIVE_COPIES{dl_active_next}};
    copy_next[COPY_RX] = dl_up_next;
  end

  for (genvar copy = 0; copy < ACTIVE_COPIES; copy++) begin : g_dl_active_copy
    (* keep *)
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        dl_active_copy_q[copy] <= 1'b0;
      end else begin
        dl_active_copy_q[copy] <= copy_next[copy];
      end
    end
  end

  // Active lanes from the strap, held static after reset
  assign lane_dw = 6'(port_quads(strap_lane_mode, port_t'(SLOT))) * 6'(QUAD_DW);

  // Flag a link trained narrower than the strap or below 32 GT/s, two DWs a lane
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trained_slow_q <= 1'b0;
    end else begin
      trained_slow_q <= (link_rate_q != RATE_TOP) | ({link_width_q, 1'b0} < lane_dw);
    end
  end

  // Count the halvings of the PHY beat share from the strap to the trained width and rate
  logic [3:0] rate_halvings;
  logic [3:0] width_halvings;

  always_comb begin
    rate_halvings = (link_rate_q >= RATE_TOP || link_rate_q == '0) ? 4'd0 : 4'(RATE_TOP - link_rate_q);
    width_halvings = 4'd0;
    for (int halving = 1; halving <= 4; halving++) begin
      if ((lane_dw >> (halving + 1)) >= 6'(link_width_q)) width_halvings = 4'(halving);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_shift_q <= '0;
    end else begin
      slot_shift_q <= rate_halvings + width_halvings;
    end
  end

  // Receive
  // Not read, because the return from L1 follows phy_rx_valid instead.
  /* verilator lint_off UNUSEDSIGNAL */
  logic rx_dllp_valid;
  logic rx_tlp_seen;
  /* verilator lint_on UNUSEDSIGNAL */
  seq_t rx_dllp_acknak_seq;
  logic rx_dllp_acknak_valid;
  logic rx_dllp_nak_seen;
  logic [NUM_CLASSES-1:0] rx_dllp_fc_valid;
  logic [NUM_CLASSES-1:0][31:0] rx_dllp_fc;
  logic rx_dllp_feature_valid;
  logic [31:0] rx_dllp_feature;
  logic rx_dllp_pm_enter_l1;
  logic rx_dllp_pm_request_ack;
  seq_t rx_next_rcv_seq;
  logic rx_acknak_request;
  logic rx_acknak_is_nak;
  logic tx_acknak_sent;
  logic rx_ack_soon;
  logic rx_tlp_received;
  error_count_t rx_bad_tlp;
  error_count_t rx_bad_dllp;
  error_count_t rx_receiver_error;

  pza_link_rx #(
      .DW(DW)
  ) u_rx (
      .clk(clk),
      .rst_n(rst_n),
      .lane_dw(lane_dw),
      .link_up(link_up_copy_q[COPY_RX]),
      .dl_up_q(dl_active_copy_q[COPY_RX]),
      .slot_shift(slot_shift_q),
      .phy_link_rx_valid(phy_link_rx_valid),
      .phy_link_rx_data(phy_link_rx_data),
      .phy_link_rx_tlp_start(phy_link_rx_tlp_start),
      .phy_link_rx_dllp_start(phy_link_rx_dllp_start),
      .phy_link_rx_end(phy_link_rx_end),
      .phy_link_rx_bad_end(phy_link_rx_bad_end),
      .link_ingress_valid(link_ingress_valid),
      .link_ingress_data(link_ingress_data),
      .link_ingress_dw_valid(link_ingress_dw_valid),
      .link_ingress_start(link_ingress_start),
      .link_ingress_end(link_ingress_end),
      .link_ingress_end_good(link_ingress_end_good),
      .rx_dllp_valid(rx_dllp_valid),
      .rx_dllp_acknak_seq(rx_dllp_acknak_seq),
      .rx_dllp_acknak_valid(rx_dllp_acknak_valid),
      .rx_dllp_nak_seen(rx_dllp_nak_seen),
      .rx_dllp_fc_valid(rx_dllp_fc_valid),
      .rx_dllp_fc(rx_dllp_fc),
      .rx_dllp_feature_valid(rx_dllp_feature_valid),
      .rx_dllp_feature(rx_dllp_feature),
      .rx_dllp_pm_enter_l1(rx_dllp_pm_enter_l1),
      .rx_dllp_pm_request_ack(rx_dllp_pm_request_ack),
      .rx_next_rcv_seq(rx_next_rcv_seq),
      .rx_acknak_request(rx_acknak_request),
      .rx_acknak_is_nak(rx_acknak_is_nak),
      .tx_acknak_sent(tx_acknak_sent),
      .ack_coalesce_cycles(ack_coalesce_cycles),
      .rx_ack_soon(rx_ack_soon),
      .rx_tlp_seen(rx_tlp_seen),
      .rx_tlp_received(rx_tlp_received),
      .rx_bad_tlp(rx_bad_tlp),
      .rx_bad_dllp(rx_bad_dllp),
      .rx_receiver_error(rx_receiver_error)
  );

  // Transmit
  logic tx_beat_valid;
  logic [DW-1:0][31:0] tx_beat_data;
  logic tx_beat_first;
  logic [DW_INDEX_W-1:0] tx_beat_first_dw;
  logic tx_beat_last;
  logic [DW_INDEX_W-1:0] tx_beat_last_dw;
  logic tx_beat_bad;
  logic tx_beat_close;
  logic [DW_INDEX_W-1:0] tx_beat_close_dw;
  logic tx_beat_close_bad;
  logic dllp_starved;
  logic pack_ready;
  logic pack_empty;
  // Read by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pack_underrun;
  logic pack_boundary;
  /* verilator lint_on UNUSEDSIGNAL */
  logic tx_all_acked;
  logic tx_replay_timeout;
  logic tx_replay_rollover;
  logic tx_dl_protocol;
  logic [1:0] dllp_valid;
  logic [1:0][31:0] dllp_body;
  logic [1:0] dllp_sent;
  logic fc_protocol_error;
  logic tx_retrain_req;
  logic pm_retrain_req;

  pza_link_tx #(
      .DW(DW),
      .QUADS(QUADS)
  ) u_tx (
      .clk(clk),
      .rst_n(rst_n),
      .lane_dw(lane_dw),
      .link_up(link_up_copy_q[COPY_TX]),
      .dl_active_q(dl_active_copy_q[COPY_TX]),
      .block_new(block_new),
      .egress_link_valid(egress_link_valid),
      .egress_link_data(egress_link_data),
      .egress_link_start(egress_link_start),
      .egress_link_start_dw(egress_link_start_dw),
      .egress_link_end(egress_link_end),
      .egress_link_end_dw(egress_link_end_dw),
      .egress_link_bad_end(egress_link_bad_end),
      .egress_link_close(egress_link_close),
      .egress_link_close_bad(egress_link_close_bad),
      .link_egress_ready(link_egress_ready),
      .link_egress_pack(link_egress_pack),
      .rx_dllp_acknak_valid(rx_dllp_acknak_valid),
      .rx_dllp_acknak_seq(rx_dllp_acknak_seq),
      .rx_dllp_nak_seen(rx_dllp_nak_seen),
      .link_replay_mem_req(link_replay_mem_req),
      .replay_link_mem_rdata(replay_link_mem_rdata),
      .tx_beat_valid(tx_beat_valid),
      .tx_beat_data(tx_beat_data),
      .tx_beat_first(tx_beat_first),
      .tx_beat_first_dw(tx_beat_first_dw),
      .tx_beat_last(tx_beat_last),
      .tx_beat_last_dw(tx_beat_last_dw),
      .tx_beat_bad(tx_beat_bad),
      .tx_beat_close(tx_beat_close),
      .tx_beat_close_dw(tx_beat_close_dw),
      .tx_beat_close_bad(tx_beat_close_bad),
      .pack_ready(pack_ready),
      .pack_empty(pack_empty),
      .dllp_waiting(dllp_valid[0]),
      .ack_soon(rx_ack_soon),
      .dllp_starved(dllp_starved),
      .replay_timer_limit(replay_timer_limit),
      .tx_all_acked(tx_all_acked),
      .link_phy_retrain_req(tx_retrain_req),
      .tx_replay_timeout(tx_replay_timeout),
      .tx_replay_rollover(tx_replay_rollover),
      .tx_dl_protocol(tx_dl_protocol)
  );

  pza_link_tx_pack #(
      .DW(DW)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .lane_dw(lane_dw),
      .link_up(link_up_copy_q[COPY_PACK]),
      .dl_active_q(dl_active_copy_q[COPY_PACK]),
      .trained_slow(trained_slow_q),
      .tx_beat_valid(tx_beat_valid),
      .tx_beat_data(tx_beat_data),
      .tx_beat_first(tx_beat_first),
      .tx_beat_first_dw(tx_beat_first_dw),
      .tx_beat_last(tx_beat_last),
      .tx_beat_last_dw(tx_beat_last_dw),
      .tx_beat_bad(tx_beat_bad),
      .tx_beat_close(tx_beat_close),
      .tx_beat_close_dw(tx_beat_close_dw),
      .tx_beat_close_bad(tx_beat_close_bad),
      .pack_ready(pack_ready),
      .pack_empty(pack_empty),
      .dllp_valid(dllp_valid),
      .dllp_body(dllp_body),
      .dllp_sent(dllp_sent),
      .dllp_starved(dllp_starved),
      .link_phy_tx_valid(link_phy_tx_valid),
      .link_phy_tx_data(link_phy_tx_data),
      .link_phy_tx_tlp_start(link_phy_tx_tlp_start),
      .link_phy_tx_dllp_start(link_phy_tx_dllp_start),
      .link_phy_tx_end(link_phy_tx_end),
      .link_phy_tx_bad_end(link_phy_tx_bad_end),
      .phy_link_tx_ready(phy_link_tx_ready),
      .pack_underrun(pack_underrun),
      .pack_boundary(pack_boundary)
  );

  // Flow control, link states and DLLP choice
  pza_link_fc #(
      .UPSTREAM(SLOT == UPSTREAM_PORT)
  ) u_fc (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up_copy_q[COPY_FC]),
      .lane_dw(lane_dw),
      .link_width(link_width_q),
      .link_rate(link_rate_q),
      .max_payload_size(max_payload_size_q),
      .rx_dllp_fc_valid(rx_dllp_fc_valid),
      .rx_dllp_fc(rx_dllp_fc),
      .rx_dllp_feature_valid(rx_dllp_feature_valid),
      .rx_dllp_feature(rx_dllp_feature),
      .rx_dllp_pm_enter_l1(rx_dllp_pm_enter_l1),
      .rx_dllp_pm_request_ack(rx_dllp_pm_request_ack),
      .rx_tlp_received(rx_tlp_received),
      .phy_rx_valid(phy_link_rx_valid),
      .rx_acknak_request(rx_acknak_request),
      .rx_acknak_is_nak(rx_acknak_is_nak),
      .rx_next_rcv_seq(rx_next_rcv_seq),
      .tx_acknak_sent(tx_acknak_sent),
      .ingress_link_fc_init(fc_init_q),
      .ingress_link_fc_allocated(fc_allocated_q),
      .link_egress_fc_limit(link_egress_fc_limit),
      .link_egress_fc_valid(link_egress_fc_valid),
      .link_ingress_fc_scaled(link_ingress_fc_scaled),
      .egress_link_fc_room(egress_link_fc_room),
      .dllp_valid(dllp_valid),
      .dllp_body(dllp_body),
      .dllp_sent(dllp_sent),
      .cfg_link_d3hot(cfg_link_d3hot),
      .egress_link_pending(egress_link_pending),
      .tx_all_acked(tx_all_acked),
      .link_dl_state(link_dl_state),
      .dl_active(dl_active),
      .dl_active_next(dl_active_next),
      .dl_up_next(dl_up_next),
      .block_new(block_new),
      .link_l1_active(link_l1_active),
      .pm_retrain_req(pm_retrain_req),
      .ack_coalesce_cycles(ack_coalesce_cycles),
      .replay_timer_limit(replay_timer_limit),
      .fc_protocol_error(fc_protocol_error)
  );

  assign link_error_count = '{
          receiver_error: rx_receiver_error,
          bad_tlp: rx_bad_tlp,
          bad_dllp: rx_bad_dllp
      };
  assign link_phy_retrain_req = tx_retrain_req | pm_retrain_req;

  // Error events toward AER
  always_comb begin
    link_error = '0;
    link_error.receiver_error = (rx_receiver_error != '0);
    link_error.bad_tlp = (rx_bad_tlp != '0);
    link_error.bad_dllp = (rx_bad_dllp != '0);
    link_error.replay_rollover = tx_replay_rollover;
    link_error.replay_timeout = tx_replay_timeout;
    link_error.dl_protocol = tx_dl_protocol;
    link_error.fc_protocol = fc_protocol_error;
  end

endmodule
