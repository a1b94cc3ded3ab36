// Piacenza-PCIeSW switch top

module pza_top
  import pza_pkg::*;
#(
    parameter logic [15:0] VENDOR_ID   = 16'h1F5A,
    parameter logic [15:0] DEVICE_ID   = 16'h0E48,
    parameter logic [ 7:0] REVISION_ID = 8'h01
) (
    // Core clock and reset
    input logic clk,
    input logic rst_n,

    // Lane strap, sampled when rst_n is released
    input lane_mode_e strap_lane_mode,

    // PHY receive stream per quad
    input logic [NUM_QUADS-1:0] phy_rx_valid,
    input logic [NUM_QUADS-1:0][QUAD_BITS-1:0] phy_rx_data,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_tlp_start,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_dllp_start,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_end,
    input logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_rx_bad_end,

    // PHY transmit stream per quad
    output logic [NUM_QUADS-1:0] phy_tx_valid,
    output logic [NUM_QUADS-1:0][QUAD_BITS-1:0] phy_tx_data,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_tlp_start,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_dllp_start,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_end,
    output logic [NUM_QUADS-1:0][QUAD_DW-1:0] phy_tx_bad_end,
    input logic [NUM_QUADS-1:0] phy_tx_ready,

    // PHY link status and requests per quad, the port's first quad is used
    input logic [NUM_QUADS-1:0] phy_link_up,
    input link_width_t [NUM_QUADS-1:0] phy_link_width,
    input link_rate_t [NUM_QUADS-1:0] phy_link_rate,
    input logic [NUM_QUADS-1:0] phy_hot_reset,
    output logic [NUM_QUADS-1:0] phy_retrain_req,
    output logic [NUM_QUADS-1:0] phy_link_disable_req,
    output logic [NUM_QUADS-1:0] phy_hot_reset_req,

    // Hot-plug sideband per downstream port (index 0 is downstream port 1)
    input logic [NUM_DOWN_PORTS-1:0] hp_presence,
    input logic [NUM_DOWN_PORTS-1:0] hp_attention_button,
    input logic [NUM_DOWN_PORTS-1:0] hp_power_fault,
    output logic [NUM_DOWN_PORTS-1:0] hp_power_enable,
    output logic [NUM_DOWN_PORTS-1:0][1:0] hp_attention_led,
    output logic [NUM_DOWN_PORTS-1:0][1:0] hp_power_led,

    // APB management port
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
    output logic mgmt_irq
);

  localparam int unsigned SLOT_MAX_QUADS = MAX_DW / QUAD_DW;

  // Resets and strap
  logic core_rst_n;
  logic strap_valid_q;
  lane_mode_e strap_lane_mode_q;
  lane_mode_e strap_lane_mode_raw_q;
  port_mask_t slot_enable_q;
  port_mask_t slot_rst_n;

  // Lane map
  port_mask_t slot_rx_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] slot_rx_data;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_tlp_start;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_dllp_start;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_end;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_rx_bad_end;
  port_mask_t slot_tx_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] slot_tx_data;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_tlp_start;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_dllp_start;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_end;
  logic [NUM_PORTS-1:0][MAX_DW-1:0] slot_tx_bad_end;
  port_mask_t slot_tx_ready;
  port_mask_t slot_link_up;
  link_width_t [NUM_PORTS-1:0] slot_link_width;
  link_rate_t [NUM_PORTS-1:0] slot_link_rate;
  port_mask_t slot_hot_reset;
  port_mask_t slot_retrain_req;
  port_mask_t link_phy_retrain_req;

  // Bank pool
  replay_mem_req_t [NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0] link_replay_mem_req;
  logic [NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0][REPLAY_ROW_BITS-1:0] replay_link_mem_rdata;
  rx_mem_req_t [NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0] ingress_rx_mem_req;
  rx_mem_rsp_t [NUM_PORTS-1:0][SLOT_MAX_QUADS-1:0] rx_ingress_mem_rsp;

  // Crossbar
  port_mask_t ingress_xbar_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] ingress_xbar_data;
  port_mask_t ingress_xbar_first;
  port_mask_t ingress_xbar_last;
  port_mask_t ingress_xbar_bad_end;
  xbar_side_t [NUM_PORTS-1:0] ingress_xbar_side;
  port_mask_t xbar_ingress_ready;
  port_mask_t xbar_egress_valid;
  logic [NUM_PORTS-1:0][MAX_BITS-1:0] xbar_egress_data;
  port_mask_t xbar_egress_first;
  port_mask_t xbar_egress_last;
  port_mask_t xbar_egress_bad_end;
  xbar_side_t [NUM_PORTS-1:0] xbar_egress_side;
  port_mask_t egress_xbar_ready;
  port_mask_t xbar_egress_next_valid;
  logic [NUM_PORTS-1:0][NEXT_BITS-1:0] xbar_egress_next_data;
  xbar_side_t [NUM_PORTS-1:0] xbar_egress_next_side;
  port_mask_t egress_xbar_next_ready;
  logic [NUM_PORTS-1:0][4:0] xbar_sched_rows_free;
  xbar_take_t [NUM_PORTS-1:0] ingress_xbar_take;
  port_mask_t xbar_ingress_take_accept;
  xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending;
  port_mask_t xbar_ingress_discard;
  port_mask_t hotplug_xbar_down;
  port_mask_t xbar_egress_discard_valid;
  tlp_class_e [NUM_PORTS-1:0] xbar_egress_discard_class;
  logic [NUM_PORTS-1:0][DATA_CREDIT_W-1:0] xbar_egress_discard_credits;
  port_mask_t xbar_output_wait;
  reader_state_e [NUM_PORTS-1:0] ingress_reader_state;

  // Scheduler
  sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req;
  sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req_taken;
  port_mask_t [NUM_PORTS-1:0] sched_queue_accept;
  fc_credit_set_t [NUM_PORTS-1:0] egress_sched_credit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_sched_class_open;
  sched_req_t [NUM_PORTS-1:0] egress_sched_local_req;
  port_mask_t sched_egress_local_accept;
  sched_book_t [NUM_PORTS-1:0] sched_book;

  // Configuration, messages and errors
  route_table_t cfg_route_table;
  route_state_t route_state_q;
  port_mask_t ingress_cfg_valid;
  tlp_hdr_t [NUM_PORTS-1:0] ingress_cfg_hdr;
  logic [NUM_PORTS-1:0][DW_BITS-1:0] ingress_cfg_data;
  logic cfg_ingress_ready;
  logic cfg_ingress_done;
  port_mask_t ingress_msg_valid;
  tlp_hdr_t [NUM_PORTS-1:0] ingress_msg_hdr;
  logic [NUM_PORTS-1:0][DW_BITS-1:0] ingress_msg_data;
  port_mask_t msg_ingress_ready;
  logic [NUM_PORTS-1:0][2:0] ingress_cfg_err_message;
  port_mask_t cfg_egress_valid;
  local_tlp_t [NUM_PORTS-1:0] cfg_egress_tlp;
  port_mask_t egress_cfg_ready;
  logic [NUM_PORTS-1:0][15:0] cfg_egress_completer_id;
  port_mask_t egress_cfg_pme_turn_off_sent;
  port_mask_t egress_cfg_poisoned_request;
  port_mask_t cfg_link_d3hot;
  port_mask_t cfg_phy_retrain_req;
  port_mask_t cfg_hotplug_secondary_reset;
  port_mask_t cfg_hotplug_link_disable;
  port_mask_t cfg_slot_power_enable;
  logic [NUM_PORTS-1:0][1:0] cfg_slot_attention_led;
  logic [NUM_PORTS-1:0][1:0] cfg_slot_power_led;

  // Hot-plug and containment
  port_mask_t hotplug_port_down;
  port_mask_t hotplug_ingress_closed;
  port_mask_t ingress_hotplug_held;
  port_mask_t hotplug_queue_drain;
  logic hotplug_upstream_discard;
  port_mask_t hotplug_queue_intx_clear;
  logic hotplug_cfg_upstream_reset;
  slot_event_t [NUM_PORTS-1:0] hotplug_cfg_slot_event;
  port_mask_t hotplug_phy_link_disable_req;
  port_mask_t hotplug_phy_hot_reset_req;
  port_mask_t [NUM_PORTS-1:0] queue_hotplug_empty;
  port_mask_t egress_hotplug_stopped;
  port_mask_t egress_tracker_alloc_valid;
  port_mask_t egress_tracker_release_valid;
  cpl_info_t [NUM_PORTS-1:0] egress_tracker_info;
  port_t [NUM_PORTS-1:0] egress_tracker_source;
  logic [NUM_PORTS-1:0][8:0] tracker_egress_free_count;
  port_mask_t ingress_tracker_cpl_valid;
  logic [NUM_PORTS-1:0][15:0] ingress_tracker_cpl_requester_id;
  logic [NUM_PORTS-1:0][9:0] ingress_tracker_cpl_tag;
  port_mask_t ingress_tracker_cpl_last;
  logic [NUM_PORTS-1:0][11:0] ingress_tracker_cpl_owed_bytes;
  logic [NUM_PORTS-1:0][6:0] ingress_tracker_cpl_owed_address;
  port_mask_t tracker_queue_valid;
  cpl_gen_t [NUM_PORTS-1:0] tracker_queue_cpl;
  port_mask_t queue_tracker_ready;
  port_mask_t hp_presence_port;
  port_mask_t hp_attention_button_port;
  port_mask_t hp_power_fault_port;

  // Management
  error_event_t [NUM_PORTS-1:0] mgmt_hotplug_contain_mask;
  port_mask_t mgmt_hotplug_contain_trigger;
  port_mask_t mgmt_hotplug_contain_release;
  logic [15:0] mgmt_hotplug_tracker_timeout;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] mgmt_route_p2p_allow;
  contain_status_t [NUM_PORTS-1:0] hotplug_mgmt_status;
  port_mask_t hotplug_mgmt_contain_event;
  port_mask_t hotplug_mgmt_tracker_timeout_event;
  error_event_t [NUM_PORTS-1:0] hotplug_error;
  error_event_t [NUM_PORTS-1:0] cfg_error;

  // Status, errors and counters
  dl_state_e [NUM_PORTS-1:0] link_dl_state;
  port_mask_t link_l1_active;
  error_event_t [NUM_PORTS-1:0] link_error;
  link_error_count_t [NUM_PORTS-1:0] link_error_count;
  error_event_t [NUM_PORTS-1:0] ingress_error;
  header_log_t [NUM_PORTS-1:0] ingress_header_log;
  count_event_t [NUM_PORTS-1:0] ingress_count;
  count_event_t [NUM_PORTS-1:0] egress_count;

  // Synchronize the core reset release
  pza_reset_sync u_core_reset (
      .clk(clk),
      .async_rst_n(rst_n),
      .sync_rst_n(core_rst_n)
  );

  // Sample the strap once after reset
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      strap_valid_q <= 1'b0;
      strap_lane_mode_q <= LANE_MODE_X16;
      strap_lane_mode_raw_q <= LANE_MODE_X16;
    end else if (!strap_valid_q) begin
      strap_valid_q <= 1'b1;
      strap_lane_mode_q <= lane_mode_normalize(strap_lane_mode);
      strap_lane_mode_raw_q <= strap_lane_mode;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      slot_enable_q <= '0;
    end else if (strap_valid_q) begin
      slot_enable_q <= active_ports(strap_lane_mode_q);
    end
  end

  // Hold unused slots in reset
  for (genvar slot = 0; slot < NUM_PORTS; slot++) begin : g_slot_reset
    logic slot_async_rst_n;

    assign slot_async_rst_n = core_rst_n & slot_enable_q[slot];

    pza_reset_sync u_slot_reset (
        .clk(clk),
        .async_rst_n(slot_async_rst_n),
        .sync_rst_n(slot_rst_n[slot])
    );
  end

  // Register the router's port state
  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      route_state_q <= '0;
    end else begin
      route_state_q.active <= slot_enable_q;
      route_state_q.down <= hotplug_port_down;
      route_state_q.p2p_allow <= mgmt_route_p2p_allow;
      for (int port = 0; port < NUM_PORTS; port++) begin
        route_state_q.bandwidth[port] <=
            link_bandwidth(slot_link_width[port], slot_link_rate[port]);
      end
    end
  end

  pza_lane_map u_lane_map (
      .strap_lane_mode(strap_lane_mode_q),
      .phy_rx_valid(phy_rx_valid),
      .phy_rx_data(phy_rx_data),
      .phy_rx_tlp_start(phy_rx_tlp_start),
      .phy_rx_dllp_start(phy_rx_dllp_start),
      .phy_rx_end(phy_rx_end),
      .phy_rx_bad_end(phy_rx_bad_end),
      .phy_tx_valid(phy_tx_valid),
      .phy_tx_data(phy_tx_data),
      .phy_tx_tlp_start(phy_tx_tlp_start),
      .phy_tx_dllp_start(phy_tx_dllp_start),
      .phy_tx_end(phy_tx_end),
      .phy_tx_bad_end(phy_tx_bad_end),
      .phy_tx_ready(phy_tx_ready),
      .phy_link_up(phy_link_up),
      .phy_link_width(phy_link_width),
      .phy_link_rate(phy_link_rate),
      .phy_hot_reset(phy_hot_reset),
      .phy_retrain_req(phy_retrain_req),
      .phy_link_disable_req(phy_link_disable_req),
      .phy_hot_reset_req(phy_hot_reset_req),
      .slot_rx_valid(slot_rx_valid),
      .slot_rx_data(slot_rx_data),
      .slot_rx_tlp_start(slot_rx_tlp_start),
      .slot_rx_dllp_start(slot_rx_dllp_start),
      .slot_rx_end(slot_rx_end),
      .slot_rx_bad_end(slot_rx_bad_end),
      .slot_tx_valid(slot_tx_valid),
      .slot_tx_data(slot_tx_data),
      .slot_tx_tlp_start(slot_tx_tlp_start),
      .slot_tx_dllp_start(slot_tx_dllp_start),
      .slot_tx_end(slot_tx_end),
      .slot_tx_bad_end(slot_tx_bad_end),
      .slot_tx_ready(slot_tx_ready),
      .slot_link_up(slot_link_up),
      .slot_link_width(slot_link_width),
      .slot_link_rate(slot_link_rate),
      .slot_hot_reset(slot_hot_reset),
      .slot_retrain_req(slot_retrain_req),
      .slot_link_disable_req(hotplug_phy_link_disable_req),
      .slot_hot_reset_req(hotplug_phy_hot_reset_req)
  );

  assign slot_retrain_req = link_phy_retrain_req | cfg_phy_retrain_req;

  pza_bank_pool u_bank_pool (
      .clk(clk),
      .strap_lane_mode(strap_lane_mode_q),
      .slot_replay_req(link_replay_mem_req),
      .slot_replay_rdata(replay_link_mem_rdata),
      .slot_rx_req(ingress_rx_mem_req),
      .slot_rx_rsp(rx_ingress_mem_rsp)
  );

  // Port slices
  for (genvar slot = 0; slot < NUM_PORTS; slot++) begin : g_slice
    logic cfg_ingress_ready_slot;
    logic cfg_ingress_done_slot;

    // Only the upstream port reaches the configuration unit
    assign cfg_ingress_ready_slot = (slot == UPSTREAM_PORT) ? cfg_ingress_ready : 1'b0;
    assign cfg_ingress_done_slot  = (slot == UPSTREAM_PORT) ? cfg_ingress_done : 1'b0;

    pza_slice #(
        .SLOT(slot)
    ) u_slice (
        .clk(clk),
        .rst_n(slot_rst_n[slot]),
        .strap_lane_mode(strap_lane_mode_q),
        .phy_rx_valid(slot_rx_valid[slot]),
        .phy_rx_data(slot_rx_data[slot]),
        .phy_rx_tlp_start(slot_rx_tlp_start[slot]),
        .phy_rx_dllp_start(slot_rx_dllp_start[slot]),
        .phy_rx_end(slot_rx_end[slot]),
        .phy_rx_bad_end(slot_rx_bad_end[slot]),
        .phy_tx_valid(slot_tx_valid[slot]),
        .phy_tx_data(slot_tx_data[slot]),
        .phy_tx_tlp_start(slot_tx_tlp_start[slot]),
        .phy_tx_dllp_start(slot_tx_dllp_start[slot]),
        .phy_tx_end(slot_tx_end[slot]),
        .phy_tx_bad_end(slot_tx_bad_end[slot]),
        .phy_tx_ready(slot_tx_ready[slot]),
        .phy_link_up(slot_link_up[slot]),
        .phy_link_width(slot_link_width[slot]),
        .phy_link_rate(slot_link_rate[slot]),
        .link_phy_retrain_req(link_phy_retrain_req[slot]),
        .link_replay_mem_req(link_replay_mem_req[slot]),
        .replay_link_mem_rdata(replay_link_mem_rdata[slot]),
        .ingress_rx_mem_req(ingress_rx_mem_req[slot]),
        .rx_ingress_mem_rsp(rx_ingress_mem_rsp[slot]),
        .ingress_xbar_valid(ingress_xbar_valid[slot]),
        .ingress_xbar_data(ingress_xbar_data[slot]),
        .ingress_xbar_first(ingress_xbar_first[slot]),
        .ingress_xbar_last(ingress_xbar_last[slot]),
        .ingress_xbar_bad_end(ingress_xbar_bad_end[slot]),
        .ingress_xbar_side(ingress_xbar_side[slot]),
        .xbar_ingress_ready(xbar_ingress_ready[slot]),
        .xbar_ingress_discard(xbar_ingress_discard[slot]),
        .ingress_xbar_take(ingress_xbar_take[slot]),
        .xbar_ingress_take_accept(xbar_ingress_take_accept[slot]),
        .xbar_ingress_pending(xbar_ingress_pending),
        .ingress_reader_state(ingress_reader_state[slot]),
        .xbar_egress_valid(xbar_egress_valid[slot]),
        .xbar_egress_data(xbar_egress_data[slot]),
        .xbar_egress_first(xbar_egress_first[slot]),
        .xbar_egress_last(xbar_egress_last[slot]),
        .xbar_egress_bad_end(xbar_egress_bad_end[slot]),
        .xbar_egress_side(xbar_egress_side[slot]),
        .egress_xbar_ready(egress_xbar_ready[slot]),
        .xbar_egress_next_valid(xbar_egress_next_valid[slot]),
        .xbar_egress_next_data(xbar_egress_next_data[slot]),
        .xbar_egress_next_side(xbar_egress_next_side[slot]),
        .egress_xbar_next_ready(egress_xbar_next_ready[slot]),
        .xbar_egress_discard_valid(xbar_egress_discard_valid[slot]),
        .xbar_egress_discard_class(xbar_egress_discard_class[slot]),
        .xbar_egress_discard_credits(xbar_egress_discard_credits[slot]),
        .queue_sched_req(queue_sched_req[slot]),
        .queue_sched_req_taken(queue_sched_req_taken[slot]),
        .sched_queue_accept(sched_queue_accept[slot]),
        .egress_sched_credit(egress_sched_credit[slot]),
        .egress_sched_class_open(egress_sched_class_open[slot]),
        .egress_sched_local_req(egress_sched_local_req[slot]),
        .sched_egress_local_accept(sched_egress_local_accept[slot]),
        .sched_book(sched_book[slot]),
        .cfg_route_table(cfg_route_table),
        .route_state(route_state_q),
        .ingress_cfg_valid(ingress_cfg_valid[slot]),
        .ingress_cfg_hdr(ingress_cfg_hdr[slot]),
        .ingress_cfg_data(ingress_cfg_data[slot]),
        .cfg_ingress_ready(cfg_ingress_ready_slot),
        .cfg_ingress_done(cfg_ingress_done_slot),
        .ingress_msg_valid(ingress_msg_valid[slot]),
        .ingress_msg_hdr(ingress_msg_hdr[slot]),
        .ingress_msg_data(ingress_msg_data[slot]),
        .msg_ingress_ready(msg_ingress_ready[slot]),
        .ingress_cfg_err_message(ingress_cfg_err_message[slot]),
        .cfg_egress_valid(cfg_egress_valid[slot]),
        .cfg_egress_tlp(cfg_egress_tlp[slot]),
        .egress_cfg_ready(egress_cfg_ready[slot]),
        .cfg_egress_completer_id(cfg_egress_completer_id[slot]),
        .egress_cfg_pme_turn_off_sent(egress_cfg_pme_turn_off_sent[slot]),
        .egress_cfg_poisoned_request(egress_cfg_poisoned_request[slot]),
        .cfg_link_d3hot(cfg_link_d3hot[slot]),
        .hotplug_port_down(hotplug_port_down[slot]),
        .hotplug_ingress_closed(hotplug_ingress_closed[slot]),
        .ingress_hotplug_held(ingress_hotplug_held[slot]),
        .hotplug_upstream_discard(hotplug_upstream_discard),
        .hotplug_queue_drain(hotplug_queue_drain),
        .hotplug_queue_intx_clear(hotplug_queue_intx_clear[slot]),
        .queue_hotplug_empty(queue_hotplug_empty[slot]),
        .egress_hotplug_stopped(egress_hotplug_stopped[slot]),
        .tracker_queue_valid(tracker_queue_valid[slot]),
        .tracker_queue_cpl(tracker_queue_cpl[slot]),
        .queue_tracker_ready(queue_tracker_ready[slot]),
        .egress_tracker_alloc_valid(egress_tracker_alloc_valid[slot]),
        .egress_tracker_release_valid(egress_tracker_release_valid[slot]),
        .egress_tracker_info(egress_tracker_info[slot]),
        .egress_tracker_source(egress_tracker_source[slot]),
        .tracker_egress_free_count(tracker_egress_free_count[slot]),
        .ingress_tracker_cpl_valid(ingress_tracker_cpl_valid[slot]),
        .ingress_tracker_cpl_requester_id(ingress_tracker_cpl_requester_id[slot]),
        .ingress_tracker_cpl_tag(ingress_tracker_cpl_tag[slot]),
        .ingress_tracker_cpl_last(ingress_tracker_cpl_last[slot]),
        .ingress_tracker_cpl_owed_bytes(ingress_tracker_cpl_owed_bytes[slot]),
        .ingress_tracker_cpl_owed_address(ingress_tracker_cpl_owed_address[slot]),
        .link_dl_state(link_dl_state[slot]),
        .link_l1_active(link_l1_active[slot]),
        .link_error(link_error[slot]),
        .link_error_count(link_error_count[slot]),
        .ingress_error(ingress_error[slot]),
        .ingress_header_log(ingress_header_log[slot]),
        .ingress_count(ingress_count[slot]),
        .egress_count(egress_count[slot])
    );
  end

  // Each egress's credit count and each crossbar output's free rows show a
  // booking two cycles after the scheduler registers it
  pza_sched #(
      .BOOK_TO_CREDIT(1),
      .BOOK_TO_ROWS  (1)
  ) u_sched (
      .clk(clk),
      .rst_n(core_rst_n),
      .queue_sched_req(queue_sched_req),
      .queue_sched_req_taken(queue_sched_req_taken),
      .egress_sched_local_req(egress_sched_local_req),
      .egress_sched_credit(egress_sched_credit),
      .egress_sched_class_open(egress_sched_class_open),
      .xbar_sched_rows_free(xbar_sched_rows_free),
      .hotplug_port_down(hotplug_port_down),
      .sched_queue_accept(sched_queue_accept),
      .sched_egress_local_accept(sched_egress_local_accept),
      .sched_book(sched_book)
  );

  // Discard at the crossbar where the ordering queues drain
  assign hotplug_xbar_down = hotplug_queue_drain;

  pza_xbar u_xbar (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_lane_mode(strap_lane_mode_q),
      .ingress_xbar_valid(ingress_xbar_valid),
      .ingress_xbar_data(ingress_xbar_data),
      .ingress_xbar_first(ingress_xbar_first),
      .ingress_xbar_last(ingress_xbar_last),
      .ingress_xbar_bad_end(ingress_xbar_bad_end),
      .ingress_xbar_side(ingress_xbar_side),
      .xbar_ingress_ready(xbar_ingress_ready),
      .sched_book(sched_book),
      .xbar_sched_rows_free(xbar_sched_rows_free),
      .ingress_xbar_take(ingress_xbar_take),
      .xbar_ingress_take_accept(xbar_ingress_take_accept),
      .xbar_ingress_pending(xbar_ingress_pending),
      .xbar_ingress_discard(xbar_ingress_discard),
      .hotplug_xbar_down(hotplug_xbar_down),
      .xbar_egress_discard_valid(xbar_egress_discard_valid),
      .xbar_egress_discard_class(xbar_egress_discard_class),
      .xbar_egress_discard_credits(xbar_egress_discard_credits),
      .xbar_output_wait(xbar_output_wait),
      .xbar_egress_valid(xbar_egress_valid),
      .xbar_egress_data(xbar_egress_data),
      .xbar_egress_first(xbar_egress_first),
      .xbar_egress_last(xbar_egress_last),
      .xbar_egress_bad_end(xbar_egress_bad_end),
      .xbar_egress_side(xbar_egress_side),
      .egress_xbar_ready(egress_xbar_ready),
      .xbar_egress_next_valid(xbar_egress_next_valid),
      .xbar_egress_next_data(xbar_egress_next_data),
      .xbar_egress_next_side(xbar_egress_next_side),
      .egress_xbar_next_ready(egress_xbar_next_ready)
  );

  pza_cfg #(
      .VENDOR_ID  (VENDOR_ID),
      .DEVICE_ID  (DEVICE_ID),
      .REVISION_ID(REVISION_ID)
  ) u_cfg (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_lane_mode(strap_lane_mode_q),
      .strap_active(slot_enable_q),
      .ingress_cfg_valid(ingress_cfg_valid[UPSTREAM_PORT]),
      .ingress_cfg_hdr(ingress_cfg_hdr[UPSTREAM_PORT]),
      .ingress_cfg_data(ingress_cfg_data[UPSTREAM_PORT]),
      .cfg_ingress_ready(cfg_ingress_ready),
      .cfg_ingress_done(cfg_ingress_done),
      .ingress_msg_valid(ingress_msg_valid),
      .ingress_msg_hdr(ingress_msg_hdr),
      .ingress_msg_data(ingress_msg_data),
      .msg_ingress_ready(msg_ingress_ready),
      .ingress_cfg_err_message(ingress_cfg_err_message),
      .cfg_egress_valid(cfg_egress_valid),
      .cfg_egress_tlp(cfg_egress_tlp),
      .egress_cfg_ready(egress_cfg_ready),
      .cfg_egress_completer_id(cfg_egress_completer_id),
      .egress_cfg_pme_turn_off_sent(egress_cfg_pme_turn_off_sent),
      .egress_cfg_poisoned_request(egress_cfg_poisoned_request),
      .cfg_route_table(cfg_route_table),
      .link_error(link_error),
      .ingress_error(ingress_error),
      .ingress_header_log(ingress_header_log),
      .link_dl_state(link_dl_state),
      .phy_link_width(slot_link_width),
      .phy_link_rate(slot_link_rate),
      .link_l1_active(link_l1_active),
      .hotplug_port_down(hotplug_port_down),
      .hotplug_cfg_upstream_reset(hotplug_cfg_upstream_reset),
      .hotplug_cfg_slot_event(hotplug_cfg_slot_event),
      .hotplug_error(hotplug_error),
      .cfg_error(cfg_error),
      .cfg_hotplug_secondary_reset(cfg_hotplug_secondary_reset),
      .cfg_hotplug_link_disable(cfg_hotplug_link_disable),
      .cfg_link_d3hot(cfg_link_d3hot),
      .cfg_phy_retrain_req(cfg_phy_retrain_req),
      .cfg_slot_power_enable(cfg_slot_power_enable),
      .cfg_slot_attention_led(cfg_slot_attention_led),
      .cfg_slot_power_led(cfg_slot_power_led)
  );

  // Hot-plug sideband is indexed from downstream port 1
  assign hp_presence_port = {hp_presence, 1'b0};
  assign hp_attention_button_port = {hp_attention_button, 1'b0};
  assign hp_power_fault_port = {hp_power_fault, 1'b0};

  // The upstream port has no slot.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_upstream_slot;
  assign unused_upstream_slot = ^{
    cfg_slot_power_enable[UPSTREAM_PORT],
    cfg_slot_attention_led[UPSTREAM_PORT],
    cfg_slot_power_led[UPSTREAM_PORT],
    ingress_cfg_valid[NUM_PORTS-1:1],
    ingress_cfg_hdr[NUM_PORTS-1:1],
    ingress_cfg_data[NUM_PORTS-1:1]
  };

  // The reader states and the waiting outputs feed the testbench's throughput split only.
  logic unused_activity;
  assign unused_activity = ^{ingress_reader_state, xbar_output_wait};
  /* verilator lint_on UNUSEDSIGNAL */

  // Drive the slot outputs
  for (genvar port = 1; port < NUM_PORTS; port++) begin : g_slot_control
    assign hp_power_enable[port-1] = cfg_slot_power_enable[port];
    assign hp_attention_led[port-1] = cfg_slot_attention_led[port];
    assign hp_power_led[port-1] = cfg_slot_power_led[port];
  end

  pza_hotplug u_hotplug (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_lane_mode(strap_lane_mode_q),
      .link_dl_state(link_dl_state),
      .phy_hotplug_link_up(slot_link_up),
      .phy_hotplug_hot_reset(slot_hot_reset[UPSTREAM_PORT]),
      .cfg_hotplug_secondary_reset(cfg_hotplug_secondary_reset),
      .cfg_hotplug_link_disable(cfg_hotplug_link_disable),
      .cfg_hotplug_power_enable(cfg_slot_power_enable),
      .link_error(link_error),
      .ingress_error(ingress_error),
      .hp_presence(hp_presence_port),
      .hp_attention_button(hp_attention_button_port),
      .hp_power_fault(hp_power_fault_port),
      .hotplug_port_down(hotplug_port_down),
      .hotplug_ingress_closed(hotplug_ingress_closed),
      .hotplug_queue_drain(hotplug_queue_drain),
      .hotplug_upstream_discard(hotplug_upstream_discard),
      .hotplug_queue_intx_clear(hotplug_queue_intx_clear),
      .hotplug_cfg_upstream_reset(hotplug_cfg_upstream_reset),
      .hotplug_cfg_slot_event(hotplug_cfg_slot_event),
      .hotplug_phy_link_disable_req(hotplug_phy_link_disable_req),
      .hotplug_phy_hot_reset_req(hotplug_phy_hot_reset_req),
      .queue_hotplug_empty(queue_hotplug_empty),
      .egress_hotplug_stopped(egress_hotplug_stopped),
      .ingress_hotplug_held(ingress_hotplug_held),
      .egress_tracker_alloc_valid(egress_tracker_alloc_valid),
      .egress_tracker_release_valid(egress_tracker_release_valid),
      .egress_tracker_info(egress_tracker_info),
      .egress_tracker_source(egress_tracker_source),
      .tracker_egress_free_count(tracker_egress_free_count),
      .ingress_tracker_cpl_valid(ingress_tracker_cpl_valid),
      .ingress_tracker_cpl_requester_id(ingress_tracker_cpl_requester_id),
      .ingress_tracker_cpl_tag(ingress_tracker_cpl_tag),
      .ingress_tracker_cpl_last(ingress_tracker_cpl_last),
      .ingress_tracker_cpl_owed_bytes(ingress_tracker_cpl_owed_bytes),
      .ingress_tracker_cpl_owed_address(ingress_tracker_cpl_owed_address),
      .tracker_queue_valid(tracker_queue_valid),
      .tracker_queue_cpl(tracker_queue_cpl),
      .queue_tracker_ready(queue_tracker_ready),
      .cfg_egress_completer_id(cfg_egress_completer_id),
      .mgmt_hotplug_contain_mask(mgmt_hotplug_contain_mask),
      .mgmt_hotplug_contain_trigger(mgmt_hotplug_contain_trigger),
      .mgmt_hotplug_contain_release(mgmt_hotplug_contain_release),
      .mgmt_hotplug_tracker_timeout(mgmt_hotplug_tracker_timeout),
      .hotplug_mgmt_status(hotplug_mgmt_status),
      .hotplug_mgmt_contain_event(hotplug_mgmt_contain_event),
      .hotplug_mgmt_tracker_timeout_event(hotplug_mgmt_tracker_timeout_event),
      .hotplug_error(hotplug_error)
  );

  pza_mgmt u_mgmt (
      .clk(clk),
      .rst_n(core_rst_n),
      .strap_lane_mode(strap_lane_mode_raw_q),
      .pclk(pclk),
      .presetn(presetn),
      .apb_psel(apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite(apb_pwrite),
      .apb_paddr(apb_paddr),
      .apb_pwdata(apb_pwdata),
      .apb_pstrb(apb_pstrb),
      .apb_prdata(apb_prdata),
      .apb_pready(apb_pready),
      .apb_pslverr(apb_pslverr),
      .ingress_count(ingress_count),
      .egress_count(egress_count),
      .link_error(link_error),
      .link_error_count(link_error_count),
      .ingress_error(ingress_error),
      .hotplug_error(hotplug_error),
      .cfg_error(cfg_error),
      .mgmt_hotplug_contain_mask(mgmt_hotplug_contain_mask),
      .mgmt_hotplug_contain_trigger(mgmt_hotplug_contain_trigger),
      .mgmt_hotplug_contain_release(mgmt_hotplug_contain_release),
      .mgmt_hotplug_tracker_timeout(mgmt_hotplug_tracker_timeout),
      .mgmt_route_p2p_allow(mgmt_route_p2p_allow),
      .hotplug_mgmt_status(hotplug_mgmt_status),
      .hotplug_mgmt_contain_event(hotplug_mgmt_contain_event),
      .hotplug_mgmt_tracker_timeout_event(hotplug_mgmt_tracker_timeout_event),
      .mgmt_irq(mgmt_irq)
  );

endmodule
