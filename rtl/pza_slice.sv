// Port slice: link layer, ingress, ordering queues and egress

module pza_slice
  import pza_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    localparam int unsigned DW = slot_dw(SLOT),
    localparam int unsigned QUADS = slot_quads(SLOT),
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned JOIN_BITS = next_beat_dw(DW) * DW_BITS,
    localparam int unsigned SLOT_MAX_QUADS = MAX_DW / QUAD_DW
) (
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // PHY stream through the lane map
    input logic phy_rx_valid,
    input logic [MAX_BITS-1:0] phy_rx_data,
    input logic [MAX_DW-1:0] phy_rx_tlp_start,
    input logic [MAX_DW-1:0] phy_rx_dllp_start,
    input logic [MAX_DW-1:0] phy_rx_end,
    input logic [MAX_DW-1:0] phy_rx_bad_end,
    output logic phy_tx_valid,
    output logic [MAX_BITS-1:0] phy_tx_data,
    output logic [MAX_DW-1:0] phy_tx_tlp_start,
    output logic [MAX_DW-1:0] phy_tx_dllp_start,
    output logic [MAX_DW-1:0] phy_tx_end,
    output logic [MAX_DW-1:0] phy_tx_bad_end,
    input logic phy_tx_ready,
    input logic phy_link_up,
    input link_width_t phy_link_width,
    input link_rate_t phy_link_rate,
    output logic link_phy_retrain_req,

    // Bank pool
    output replay_mem_req_t [SLOT_MAX_QUADS-1:0] link_replay_mem_req,
    input logic [SLOT_MAX_QUADS-1:0][REPLAY_ROW_BITS-1:0] replay_link_mem_rdata,
    output rx_mem_req_t [SLOT_MAX_QUADS-1:0] ingress_rx_mem_req,
    input rx_mem_rsp_t [SLOT_MAX_QUADS-1:0] rx_ingress_mem_rsp,

    // Crossbar
    output logic ingress_xbar_valid,
    output logic [MAX_BITS-1:0] ingress_xbar_data,
    output logic ingress_xbar_first,
    output logic ingress_xbar_last,
    output logic ingress_xbar_bad_end,
    output xbar_side_t ingress_xbar_side,
    input logic xbar_ingress_ready,
    input logic xbar_ingress_discard,
    output xbar_take_t ingress_xbar_take,
    input logic xbar_ingress_take_accept,
    input xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending,
    output reader_state_e ingress_reader_state,
    input logic xbar_egress_valid,
    input logic [MAX_BITS-1:0] xbar_egress_data,
    input logic xbar_egress_first,
    input logic xbar_egress_last,
    input logic xbar_egress_bad_end,
    input xbar_side_t xbar_egress_side,
    output logic egress_xbar_ready,
    input logic xbar_egress_next_valid,
    input logic [NEXT_BITS-1:0] xbar_egress_next_data,
    input xbar_side_t xbar_egress_next_side,
    output logic egress_xbar_next_ready,
    input logic xbar_egress_discard_valid,
    input tlp_class_e xbar_egress_discard_class,
    input logic [DATA_CREDIT_W-1:0] xbar_egress_discard_credits,

    // Scheduler
    output sched_req_t [NUM_PORTS-1:0] queue_sched_req,
    output sched_req_t [NUM_PORTS-1:0] queue_sched_req_taken,
    input port_mask_t sched_queue_accept,
    output fc_credit_set_t egress_sched_credit,
    output logic [NUM_CLASSES-1:0] egress_sched_class_open,
    output sched_req_t egress_sched_local_req,
    input logic sched_egress_local_accept,
    input sched_book_t sched_book,

    // Configuration, messages and errors
    input route_table_t cfg_route_table,
    input route_state_t route_state,
    output logic ingress_cfg_valid,
    output tlp_hdr_t ingress_cfg_hdr,
    output logic [DW_BITS-1:0] ingress_cfg_data,
    input logic cfg_ingress_ready,
    input logic cfg_ingress_done,
    output logic ingress_msg_valid,
    output tlp_hdr_t ingress_msg_hdr,
    output logic [DW_BITS-1:0] ingress_msg_data,
    input logic msg_ingress_ready,
    output logic [2:0] ingress_cfg_err_message,
    input logic cfg_egress_valid,
    input local_tlp_t cfg_egress_tlp,
    output logic egress_cfg_ready,
    input logic [15:0] cfg_egress_completer_id,
    output logic egress_cfg_pme_turn_off_sent,
    output logic egress_cfg_poisoned_request,
    input logic cfg_link_d3hot,

    // Hot-plug and containment
    input logic hotplug_port_down,
    input logic hotplug_ingress_closed,
    output logic ingress_hotplug_held,
    input logic hotplug_upstream_discard,
    input port_mask_t hotplug_queue_drain,
    input logic hotplug_queue_intx_clear,
    output port_mask_t queue_hotplug_empty,
    output logic egress_hotplug_stopped,
    input logic tracker_queue_valid,
    input cpl_gen_t tracker_queue_cpl,
    output logic queue_tracker_ready,
    output logic egress_tracker_alloc_valid,
    output logic egress_tracker_release_valid,
    output cpl_info_t egress_tracker_info,
    output port_t egress_tracker_source,
    input logic [8:0] tracker_egress_free_count,
    output logic ingress_tracker_cpl_valid,
    output logic [15:0] ingress_tracker_cpl_requester_id,
    output logic [9:0] ingress_tracker_cpl_tag,
    output logic ingress_tracker_cpl_last,
    output logic [11:0] ingress_tracker_cpl_owed_bytes,
    output logic [6:0] ingress_tracker_cpl_owed_address,

    // Status, errors and counters
    output dl_state_e link_dl_state,
    output logic link_l1_active,
    output error_event_t link_error,
    output link_error_count_t link_error_count,
    output error_event_t ingress_error,
    output header_log_t ingress_header_log,
    output count_event_t ingress_count,
    output count_event_t egress_count
);

  localparam int unsigned DW_INDEX_W = $clog2(DW);
  localparam int unsigned LANE_DW_W = $clog2(DW + 1);

  // DWs of each beat that the strapped lanes fill
  logic [LANE_DW_W-1:0] strap_lane_dw;

  // Link layer to ingress, before and after marker alignment
  logic link_align_valid;
  logic [BITS-1:0] link_align_data;
  logic [DW-1:0] link_align_dw_valid;
  logic [DW-1:0] link_align_start;
  logic [DW-1:0] link_align_end;
  logic [DW-1:0] link_align_end_good;
  logic link_ingress_valid;
  logic [BITS-1:0] link_ingress_data;
  logic [DW-1:0] link_ingress_dw_valid;
  logic [DW-1:0] link_ingress_start;
  logic [DW-1:0] link_ingress_end;
  logic [DW-1:0] link_ingress_end_good;
  fc_credit_set_t ingress_link_fc_init;
  fc_credit_set_t ingress_link_fc_allocated;
  logic link_ingress_fc_scaled;

  // Egress to link layer
  logic egress_link_valid;
  logic [BITS-1:0] egress_link_data;
  logic egress_link_start;
  logic [DW_INDEX_W-1:0] egress_link_start_dw;
  logic egress_link_end;
  logic [DW_INDEX_W-1:0] egress_link_end_dw;
  logic egress_link_bad_end;
  logic egress_link_close;
  logic egress_link_close_bad;
  logic link_egress_ready;
  logic link_egress_pack;
  fc_credit_set_t link_egress_fc_limit;
  logic link_egress_fc_valid;
  logic egress_link_pending;

  // Hold off L1 while the egress has a TLP on its way to the link
  // Each stage hands on within a few cycles, so the link layer waits for a run of idle cycles.
  assign egress_link_pending = cfg_egress_valid | egress_sched_local_req.valid | xbar_egress_valid
                             | egress_link_valid;

  // Ordering queues to ingress and egress
  logic ingress_queue_valid;
  desc_t ingress_queue_desc;
  logic queue_ingress_ready;
  logic queue_ingress_xfer_valid;
  desc_t queue_ingress_xfer_desc;
  logic ingress_queue_xfer_ready;
  logic ingress_queue_xfer_lead;
  logic queue_ingress_free_valid;
  desc_t queue_ingress_free_desc;
  logic ingress_queue_free_ready;
  logic queue_egress_ur_valid;
  cpl_gen_t queue_egress_ur;
  logic egress_queue_ur_ready;

  // Non-posted requests discarded at a down output, back to the ordering queue
  logic ingress_queue_ur_valid;
  desc_t ingress_queue_ur_desc;
  logic queue_ingress_ur_ready;

  // Narrow the slot's share of the pooled banks
  replay_mem_req_t [QUADS-1:0] link_replay_mem_req_used;
  rx_mem_req_t [QUADS-1:0] ingress_rx_mem_req_used;
  logic [BITS-1:0] phy_tx_data_used;
  logic [DW-1:0] phy_tx_tlp_start_used;
  logic [DW-1:0] phy_tx_dllp_start_used;
  logic [DW-1:0] phy_tx_end_used;
  logic [DW-1:0] phy_tx_bad_end_used;

  for (genvar index = 0; index < SLOT_MAX_QUADS; index++) begin : g_bank
    if (index < QUADS) begin : g_used
      assign link_replay_mem_req[index] = link_replay_mem_req_used[index];
      assign ingress_rx_mem_req[index]  = ingress_rx_mem_req_used[index];
    end else begin : g_unused
      assign link_replay_mem_req[index] = '0;
      assign ingress_rx_mem_req[index]  = '0;
    end
  end

  // Widen the transmit stream to the x16 lanes
  always_comb begin
    phy_tx_data = '0;
    phy_tx_tlp_start = '0;
    phy_tx_dllp_start = '0;
    phy_tx_end = '0;
    phy_tx_bad_end = '0;
    phy_tx_data[BITS-1:0] = phy_tx_data_used;
    phy_tx_tlp_start[DW-1:0] = phy_tx_tlp_start_used;
    phy_tx_dllp_start[DW-1:0] = phy_tx_dllp_start_used;
    phy_tx_end[DW-1:0] = phy_tx_end_used;
    phy_tx_bad_end[DW-1:0] = phy_tx_bad_end_used;
  end

  // The wide slot buses carry zeros above this slot's width.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_upper;
  assign unused_upper = ^{
    phy_rx_data,
    phy_rx_tlp_start,
    phy_rx_dllp_start,
    phy_rx_end,
    phy_rx_bad_end,
    replay_link_mem_rdata,
    rx_ingress_mem_rsp,
    xbar_egress_data,
    xbar_egress_next_data
  };
  /* verilator lint_on UNUSEDSIGNAL */

  pza_link #(
      .SLOT(SLOT)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(strap_lane_mode),
      .phy_link_rx_valid(phy_rx_valid),
      .phy_link_rx_data(phy_rx_data[BITS-1:0]),
      .phy_link_rx_tlp_start(phy_rx_tlp_start[DW-1:0]),
      .phy_link_rx_dllp_start(phy_rx_dllp_start[DW-1:0]),
      .phy_link_rx_end(phy_rx_end[DW-1:0]),
      .phy_link_rx_bad_end(phy_rx_bad_end[DW-1:0]),
      .link_phy_tx_valid(phy_tx_valid),
      .link_phy_tx_data(phy_tx_data_used),
      .link_phy_tx_tlp_start(phy_tx_tlp_start_used),
      .link_phy_tx_dllp_start(phy_tx_dllp_start_used),
      .link_phy_tx_end(phy_tx_end_used),
      .link_phy_tx_bad_end(phy_tx_bad_end_used),
      .phy_link_tx_ready(phy_tx_ready),
      .phy_link_up(phy_link_up),
      .phy_link_width(phy_link_width),
      .phy_link_rate(phy_link_rate),
      .link_phy_retrain_req(link_phy_retrain_req),
      .cfg_link_max_payload_size(cfg_route_table[SLOT].max_payload_size),
      .link_replay_mem_req(link_replay_mem_req_used),
      .replay_link_mem_rdata(replay_link_mem_rdata[QUADS-1:0]),
      .link_ingress_valid(link_align_valid),
      .link_ingress_data(link_align_data),
      .link_ingress_dw_valid(link_align_dw_valid),
      .link_ingress_start(link_align_start),
      .link_ingress_end(link_align_end),
      .link_ingress_end_good(link_align_end_good),
      .ingress_link_fc_init(ingress_link_fc_init),
      .ingress_link_fc_allocated(ingress_link_fc_allocated),
      .link_ingress_fc_scaled(link_ingress_fc_scaled),
      .link_egress_fc_limit(link_egress_fc_limit),
      .link_egress_fc_valid(link_egress_fc_valid),
      .egress_link_fc_room(egress_sched_credit),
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
      .egress_link_pending(egress_link_pending),
      .cfg_link_d3hot(cfg_link_d3hot),
      .link_dl_state(link_dl_state),
      .link_l1_active(link_l1_active),
      .link_error(link_error),
      .link_error_count(link_error_count)
  );

  assign strap_lane_dw = LANE_DW_W'(port_quads(strap_lane_mode, SLOT) * QUAD_DW);

  pza_rx_align #(
      .DW(DW)
  ) u_rx_align (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_dw(strap_lane_dw),
      .link_align_flush(link_dl_state != DL_ACTIVE),
      .link_align_valid(link_align_valid),
      .link_align_data(link_align_data),
      .link_align_dw_valid(link_align_dw_valid),
      .link_align_start(link_align_start),
      .link_align_end(link_align_end),
      .link_align_end_good(link_align_end_good),
      .align_ingress_valid(link_ingress_valid),
      .align_ingress_data(link_ingress_data),
      .align_ingress_dw_valid(link_ingress_dw_valid),
      .align_ingress_start(link_ingress_start),
      .align_ingress_end(link_ingress_end),
      .align_ingress_end_good(link_ingress_end_good)
  );

  pza_ingress #(
      .SLOT(SLOT)
  ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(strap_lane_mode),
      .link_ingress_valid(link_ingress_valid),
      .link_ingress_data(link_ingress_data),
      .link_ingress_dw_valid(link_ingress_dw_valid),
      .link_ingress_start(link_ingress_start),
      .link_ingress_end(link_ingress_end),
      .link_ingress_end_good(link_ingress_end_good),
      .link_dl_state(link_dl_state),
      .link_ingress_fc_scaled(link_ingress_fc_scaled),
      .ingress_link_fc_init(ingress_link_fc_init),
      .ingress_link_fc_allocated(ingress_link_fc_allocated),
      .ingress_rx_mem_req(ingress_rx_mem_req_used),
      .rx_ingress_mem_rsp(rx_ingress_mem_rsp[QUADS-1:0]),
      .cfg_route_table(cfg_route_table),
      .route_state(route_state),
      .hotplug_port_down(hotplug_ingress_closed),
      .ingress_hotplug_held(ingress_hotplug_held),
      .ingress_queue_valid(ingress_queue_valid),
      .ingress_queue_desc(ingress_queue_desc),
      .queue_ingress_ready(queue_ingress_ready),
      .ingress_cfg_valid(ingress_cfg_valid),
      .ingress_cfg_hdr(ingress_cfg_hdr),
      .ingress_cfg_data(ingress_cfg_data),
      .cfg_ingress_ready(cfg_ingress_ready),
      .cfg_ingress_done(cfg_ingress_done),
      .ingress_msg_valid(ingress_msg_valid),
      .ingress_msg_hdr(ingress_msg_hdr),
      .ingress_msg_data(ingress_msg_data),
      .msg_ingress_ready(msg_ingress_ready),
      .queue_ingress_xfer_valid(queue_ingress_xfer_valid),
      .queue_ingress_xfer_desc(queue_ingress_xfer_desc),
      .ingress_queue_xfer_ready(ingress_queue_xfer_ready),
      .ingress_queue_xfer_lead(ingress_queue_xfer_lead),
      .queue_ingress_free_valid(queue_ingress_free_valid),
      .queue_ingress_free_desc(queue_ingress_free_desc),
      .ingress_queue_free_ready(ingress_queue_free_ready),
      .ingress_xbar_valid(ingress_xbar_valid),
      .ingress_xbar_data(ingress_xbar_data),
      .ingress_xbar_first(ingress_xbar_first),
      .ingress_xbar_last(ingress_xbar_last),
      .ingress_xbar_bad_end(ingress_xbar_bad_end),
      .ingress_xbar_side(ingress_xbar_side),
      .xbar_ingress_ready(xbar_ingress_ready),
      .xbar_ingress_discard(xbar_ingress_discard),
      .ingress_xbar_take(ingress_xbar_take),
      .xbar_ingress_take_accept(xbar_ingress_take_accept),
      .xbar_ingress_pending(xbar_ingress_pending),
      .ingress_reader_state(ingress_reader_state),
      .ingress_queue_ur_valid(ingress_queue_ur_valid),
      .ingress_queue_ur_desc(ingress_queue_ur_desc),
      .queue_ingress_ur_ready(queue_ingress_ur_ready),
      .ingress_tracker_cpl_valid(ingress_tracker_cpl_valid),
      .ingress_tracker_cpl_requester_id(ingress_tracker_cpl_requester_id),
      .ingress_tracker_cpl_tag(ingress_tracker_cpl_tag),
      .ingress_tracker_cpl_last(ingress_tracker_cpl_last),
      .ingress_tracker_cpl_owed_bytes(ingress_tracker_cpl_owed_bytes),
      .ingress_tracker_cpl_owed_address(ingress_tracker_cpl_owed_address),
      .ingress_error(ingress_error),
      .ingress_header_log(ingress_header_log),
      .ingress_cfg_err_message(ingress_cfg_err_message),
      .ingress_count(ingress_count)
  );

  pza_queue #(
      .SLOT(SLOT)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(strap_lane_mode),
      .ingress_queue_valid(ingress_queue_valid),
      .ingress_queue_desc(ingress_queue_desc),
      .queue_ingress_ready(queue_ingress_ready),
      .ingress_queue_ur_valid(ingress_queue_ur_valid),
      .ingress_queue_ur_desc(ingress_queue_ur_desc),
      .queue_ingress_ur_ready(queue_ingress_ur_ready),
      .queue_sched_req(queue_sched_req),
      .queue_sched_req_taken(queue_sched_req_taken),
      .sched_queue_accept(sched_queue_accept),
      .ingress_queue_xfer_lead(ingress_queue_xfer_lead),
      .queue_ingress_xfer_valid(queue_ingress_xfer_valid),
      .queue_ingress_xfer_desc(queue_ingress_xfer_desc),
      .ingress_queue_xfer_ready(ingress_queue_xfer_ready),
      .queue_ingress_free_valid(queue_ingress_free_valid),
      .queue_ingress_free_desc(queue_ingress_free_desc),
      .ingress_queue_free_ready(ingress_queue_free_ready),
      .queue_egress_ur_valid(queue_egress_ur_valid),
      .queue_egress_ur(queue_egress_ur),
      .egress_queue_ur_ready(egress_queue_ur_ready),
      .hotplug_queue_drain(hotplug_queue_drain),
      .hotplug_queue_intx_clear(hotplug_queue_intx_clear),
      .queue_hotplug_empty(queue_hotplug_empty),
      .tracker_queue_valid(tracker_queue_valid),
      .tracker_queue_cpl(tracker_queue_cpl),
      .queue_tracker_ready(queue_tracker_ready)
  );

  pza_egress #(
      .SLOT(SLOT)
  ) u_egress (
      .clk(clk),
      .rst_n(rst_n),
      .strap_lane_mode(strap_lane_mode),
      .xbar_egress_valid(xbar_egress_valid),
      .xbar_egress_data(xbar_egress_data[BITS-1:0]),
      .xbar_egress_first(xbar_egress_first),
      .xbar_egress_last(xbar_egress_last),
      .xbar_egress_bad_end(xbar_egress_bad_end),
      .xbar_egress_side(xbar_egress_side),
      .egress_xbar_ready(egress_xbar_ready),
      .xbar_egress_next_valid(xbar_egress_next_valid),
      .xbar_egress_next_data(xbar_egress_next_data[JOIN_BITS-1:0]),
      .xbar_egress_next_side(xbar_egress_next_side),
      .egress_xbar_next_ready(egress_xbar_next_ready),
      .xbar_egress_discard_valid(xbar_egress_discard_valid),
      .xbar_egress_discard_class(xbar_egress_discard_class),
      .xbar_egress_discard_credits(xbar_egress_discard_credits),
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
      .link_egress_fc_limit(link_egress_fc_limit),
      .link_egress_fc_valid(link_egress_fc_valid),
      .link_dl_state(link_dl_state),
      .egress_sched_credit(egress_sched_credit),
      .egress_sched_class_open(egress_sched_class_open),
      .egress_sched_local_req(egress_sched_local_req),
      .sched_egress_local_accept(sched_egress_local_accept),
      .sched_book(sched_book),
      .queue_egress_ur_valid(queue_egress_ur_valid),
      .queue_egress_ur(queue_egress_ur),
      .egress_queue_ur_ready(egress_queue_ur_ready),
      .cfg_egress_valid(cfg_egress_valid),
      .cfg_egress_tlp(cfg_egress_tlp),
      .egress_cfg_ready(egress_cfg_ready),
      .cfg_egress_completer_id(cfg_egress_completer_id),
      .egress_tracker_alloc_valid(egress_tracker_alloc_valid),
      .egress_tracker_release_valid(egress_tracker_release_valid),
      .egress_tracker_info(egress_tracker_info),
      .egress_tracker_source(egress_tracker_source),
      .tracker_egress_free_count(tracker_egress_free_count),
      .hotplug_port_down(hotplug_port_down),
      .hotplug_upstream_discard(hotplug_upstream_discard),
      .egress_hotplug_stopped(egress_hotplug_stopped),
      .egress_cfg_pme_turn_off_sent(egress_cfg_pme_turn_off_sent),
      .egress_cfg_poisoned_request(egress_cfg_poisoned_request),
      .egress_count(egress_count)
  );

endmodule
