// Ingress transaction layer

module pza_ingress
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned DW = slot_dw(SLOT),
    parameter int unsigned QUADS = slot_quads(SLOT),
    localparam int unsigned BITS = DW * DW_BITS
) (
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Received TLPs from the link layer
    input logic link_ingress_valid,
    input logic [BITS-1:0] link_ingress_data,
    input logic [DW-1:0] link_ingress_dw_valid,
    input logic [DW-1:0] link_ingress_start,
    input logic [DW-1:0] link_ingress_end,
    input logic [DW-1:0] link_ingress_end_good,
    input dl_state_e link_dl_state,
    input logic link_ingress_fc_scaled,

    // Credits advertised to the partner
    output fc_credit_set_t ingress_link_fc_init,
    output fc_credit_set_t ingress_link_fc_allocated,

    // Receive banks of the port's quads
    output rx_mem_req_t [QUADS-1:0] ingress_rx_mem_req,
    input  rx_mem_rsp_t [QUADS-1:0] rx_ingress_mem_rsp,

    // Routing inputs
    input route_table_t cfg_route_table,
    input route_state_t route_state,
    // Link Disable, Secondary Bus Reset and containment only, never the link state
    input logic hotplug_port_down,

    // Old-session TLPs still held, upstream port only
    output logic ingress_hotplug_held,

    // Descriptors to the ordering queues
    output logic  ingress_queue_valid,
    output desc_t ingress_queue_desc,
    input  logic  queue_ingress_ready,

    // Configuration requests to the configuration unit
    output logic ingress_cfg_valid,
    output tlp_hdr_t ingress_cfg_hdr,
    output logic [DW_BITS-1:0] ingress_cfg_data,
    input logic cfg_ingress_ready,
    input logic cfg_ingress_done,

    // Messages consumed by the switch
    output logic ingress_msg_valid,
    output tlp_hdr_t ingress_msg_hdr,
    output logic [DW_BITS-1:0] ingress_msg_data,
    input logic msg_ingress_ready,

    // Transfers of accepted bookings
    input  logic  queue_ingress_xfer_valid,
    input  desc_t queue_ingress_xfer_desc,
    output logic  ingress_queue_xfer_ready,
    output logic  ingress_queue_xfer_lead,

    // Storage released by the ordering queues
    input  logic  queue_ingress_free_valid,
    input  desc_t queue_ingress_free_desc,
    output logic  ingress_queue_free_ready,

    // Crossbar input
    output logic ingress_xbar_valid,
    output logic [MAX_BITS-1:0] ingress_xbar_data,
    output logic ingress_xbar_first,
    output logic ingress_xbar_last,
    output logic ingress_xbar_bad_end,
    output xbar_side_t ingress_xbar_side,
    input logic xbar_ingress_ready,
    input logic xbar_ingress_discard,

    // Takes of bookings
    output xbar_take_t ingress_xbar_take,
    input logic xbar_ingress_take_accept,
    input xbar_pending_t [NUM_PORTS-1:0] xbar_ingress_pending,
    output reader_state_e ingress_reader_state,

    // Non-posted requests discarded at a down output
    output logic  ingress_queue_ur_valid,
    output desc_t ingress_queue_ur_desc,
    input  logic  queue_ingress_ur_ready,

    // Completions that passed the data link checks, for the tracker
    output logic ingress_tracker_cpl_valid,
    output logic [15:0] ingress_tracker_cpl_requester_id,
    output logic [9:0] ingress_tracker_cpl_tag,
    output logic ingress_tracker_cpl_last,
    output logic [11:0] ingress_tracker_cpl_owed_bytes,
    output logic [6:0] ingress_tracker_cpl_owed_address,

    // Errors, error messages received and counters
    output error_event_t ingress_error,
    output header_log_t ingress_header_log,
    output logic [2:0] ingress_cfg_err_message,
    output count_event_t ingress_count
);

  localparam int unsigned HEADERS = QUADS * RX_HDR_ROWS * RX_HDR_BANKS;
  localparam int unsigned HDR_BANK_ROWS = QUADS * RX_HDR_ROWS;
  localparam int unsigned SUB_ROWS = QUADS * RX_SUB_ROWS;
  localparam int unsigned GROUP_ROWS = QUADS * RX_GROUP_ROWS;
  localparam int unsigned WRITE_QUEUE = 4;

  // Port width and session state
  // The link layer reports DL_Active no later than a TLP's first fragment, so the link state is
  // taken from it directly. A port-down derived from it would fall some cycles late and drop
  // TLPs that the link layer has acknowledged.
  logic [2:0] active_quads;
  logic port_closed;

  assign active_quads = 3'(port_quads(lane_mode_normalize(strap_lane_mode), SLOT));
  assign port_closed  = (link_dl_state != DL_ACTIVE) || hotplug_port_down;

  // Parse the stream
  logic parse_valid;
  logic parse_force_end;
  logic [MAX_BEAT_HEADERS-1:0] parse_hdr_valid;
  parse_hdr_t [MAX_BEAT_HEADERS-1:0] parse_hdr;
  logic [MAX_BEAT_GRANULES-1:0] parse_granule_valid;
  parse_granule_t [MAX_BEAT_GRANULES-1:0] parse_granule;
  logic [MAX_BEAT_HEADERS-1:0] parse_end_valid;
  parse_end_t [MAX_BEAT_HEADERS-1:0] parse_end;

  pza_ingress_parse #(
      .DW(DW)
  ) u_parse (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .active_quads                (active_quads),
      .link_ingress_valid          (link_ingress_valid),
      .link_ingress_data           (link_ingress_data),
      .link_ingress_dw_valid       (link_ingress_dw_valid),
      .link_ingress_start          (link_ingress_start),
      .link_ingress_end            (link_ingress_end),
      .link_ingress_end_good       (link_ingress_end_good),
      .port_closed                 (port_closed),
      .parse_store_valid_q3        (parse_valid),
      .parse_store_force_end_q3    (parse_force_end),
      .parse_store_hdr_valid_q3    (parse_hdr_valid),
      .parse_store_hdr_q3          (parse_hdr),
      .parse_store_granule_valid_q3(parse_granule_valid),
      .parse_store_granule_q3      (parse_granule),
      .parse_store_end_valid_q3    (parse_end_valid),
      .parse_store_end_q3          (parse_end)
  );

  // Store headers and payload
  logic [RX_HDR_BANKS-1:0] store_hdr_write;
  hdr_row_t [RX_HDR_BANKS-1:0] store_hdr_row;
  tlp_hdr_t [RX_HDR_BANKS-1:0] store_hdr_data;
  logic [SUB_BANKS-1:0] store_payload_write;
  granule_addr_t [SUB_BANKS-1:0] store_payload_addr;
  logic [SUB_BANKS-1:0][RX_GRANULE_BITS-1:0] store_payload_data;
  logic store_group_write;
  group_index_t store_group_index;
  logic [RX_GROUP_BITS-1:0] store_group_data;
  group_index_t store_link_next;
  logic [RX_HDR_BANKS-1:0] store_record_push;
  order_record_t [RX_HDR_BANKS-1:0] store_record;
  logic [RX_HDR_BANKS-1:0] reader_start_read;
  hdr_row_t [RX_HDR_BANKS-1:0] reader_start_row;
  start_info_t [RX_HDR_BANKS-1:0] start_info;
  logic [RX_HDR_BANKS-1:0] reader_count_read;
  hdr_row_t [RX_HDR_BANKS-1:0] reader_count_row;
  granule_count_t [RX_HDR_BANKS-1:0] final_count;
  logic [RX_HDR_BANKS-1:0] check_first_read;
  hdr_row_t [RX_HDR_BANKS-1:0] check_first_row;
  logic [RX_HDR_BANKS-1:0][DW_BITS-1:0] first_dw;
  end_status_t [2**$clog2(HEADERS)-1:0] end_status;
  logic [RX_HDR_BANKS-1:0] status_write;
  logic [RX_HDR_BANKS-1:0][$clog2(HEADERS)-4:0] status_row;
  end_status_t [RX_HDR_BANKS-1:0] status_next;
  logic open_valid;
  hdr_index_t open_index;
  granule_count_t open_placed;
  group_index_t active_row;
  group_row_t active_entries;
  logic [WRITE_QUEUE-1:0] pending_valid;
  group_write_t [WRITE_QUEUE-1:0] pending;
  logic hdr_free_valid;
  hdr_index_t hdr_free_index;
  logic [SUB_BANKS-1:0] granule_free_valid;
  granule_addr_t [SUB_BANKS-1:0] granule_free_addr;
  logic group_free_valid;
  group_index_t group_free_index;
  logic [RX_HDR_BANKS-1:0][$clog2(HDR_BANK_ROWS+1)-1:0] hdr_free_count;
  logic [SUB_BANKS-1:0][$clog2(SUB_ROWS+1)-1:0] granule_free_count;
  logic [$clog2(GROUP_ROWS+1)-1:0] group_free_count;
  logic [NUM_CLASSES-1:0][3:0] consumed_hdr;
  logic [NUM_CLASSES-1:0][12:0] consumed_data;
  logic [NUM_CLASSES-1:0][3:0] released_hdr;
  logic [NUM_CLASSES-1:0][12:0] released_data;
  logic store_overflow;
  logic store_truncated;
  logic credit_check;
  class_headroom_t hdr_headroom;
  class_headroom_t data_headroom;

  pza_ingress_store #(
      .QUADS(QUADS)
  ) u_store (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .active_quads                (active_quads),
      .parse_store_valid_q3        (parse_valid),
      .parse_store_force_end_q3    (parse_force_end),
      .parse_store_hdr_valid_q3    (parse_hdr_valid),
      .parse_store_hdr_q3          (parse_hdr),
      .parse_store_granule_valid_q3(parse_granule_valid),
      .parse_store_granule_q3      (parse_granule),
      .parse_store_end_valid_q3    (parse_end_valid),
      .parse_store_end_q3          (parse_end),
      .store_hdr_write_q4          (store_hdr_write),
      .store_hdr_row_q4            (store_hdr_row),
      .store_hdr_data_q4           (store_hdr_data),
      .store_payload_write_q5      (store_payload_write),
      .store_payload_addr_q5       (store_payload_addr),
      .store_payload_data_q5       (store_payload_data),
      .store_group_write_q5        (store_group_write),
      .store_group_index_q5        (store_group_index),
      .store_group_data_q5         (store_group_data),
      .store_link_next_q5          (store_link_next),
      .store_record_push           (store_record_push),
      .store_record                (store_record),
      .reader_start_read           (reader_start_read),
      .reader_start_row            (reader_start_row),
      .store_reader_start_info     (start_info),
      .reader_count_read           (reader_count_read),
      .reader_count_row            (reader_count_row),
      .store_reader_count          (final_count),
      .check_first_read            (check_first_read),
      .check_first_row             (check_first_row),
      .store_check_first_dw        (first_dw),
      .store_end_status            (end_status),
      .store_status_write          (status_write),
      .store_status_row            (status_row),
      .store_status_next           (status_next),
      .store_open_valid            (open_valid),
      .store_open_index            (open_index),
      .store_open_placed           (open_placed),
      .store_active_row            (active_row),
      .store_active_entries        (active_entries),
      .store_pending_valid         (pending_valid),
      .store_pending               (pending),
      .reader_hdr_free_valid       (hdr_free_valid),
      .reader_hdr_free_index       (hdr_free_index),
      .reader_granule_free_valid   (granule_free_valid),
      .reader_granule_free_addr    (granule_free_addr),
      .reader_group_free_valid     (group_free_valid),
      .reader_group_free_index     (group_free_index),
      .store_hdr_free_count        (hdr_free_count),
      .store_granule_free_count    (granule_free_count),
      .store_group_free_count      (group_free_count),
      .credit_store_check          (credit_check),
      .credit_store_hdr_headroom   (hdr_headroom),
      .credit_store_data_headroom  (data_headroom),
      .store_consumed_hdr          (consumed_hdr),
      .store_consumed_data         (consumed_data),
      .store_released_hdr          (released_hdr),
      .store_released_data         (released_data),
      .store_overflow              (store_overflow),
      .store_truncated             (store_truncated),
      .store_count                 (ingress_count)
  );

  // Check and route headers
  logic [RX_HDR_BANKS-1:0] reader_hdr_read;
  logic [RX_HDR_BANKS-1:0] reader_hdr_read_q;
  hdr_row_t reader_hdr_row_q;
  logic [RX_HDR_BANKS-1:0] check_hdr_read_q;
  hdr_row_t check_hdr_row_q;
  tlp_hdr_t [RX_HDR_BANKS-1:0] hdr_read_data;
  logic check_free_valid;
  hdr_index_t check_free_hdr_index;
  group_index_t check_free_group_index;
  logic check_malformed;
  logic check_poisoned;
  logic check_unsupported;
  logic check_unexpected_completion;

  pza_ingress_check #(
      .SLOT (SLOT),
      .QUADS(QUADS)
  ) u_check (
      .clk                             (clk),
      .rst_n                           (rst_n),
      .store_record_push               (store_record_push),
      .store_record                    (store_record),
      .store_end_status                (end_status),
      .port_closed                     (port_closed),
      .ingress_hotplug_held            (ingress_hotplug_held),
      .reader_hdr_read                 (reader_hdr_read),
      .check_hdr_read_q                (check_hdr_read_q),
      .check_hdr_row_q                 (check_hdr_row_q),
      .hdr_read_data                   (hdr_read_data),
      .check_first_read                (check_first_read),
      .check_first_row                 (check_first_row),
      .store_check_first_dw            (first_dw),
      .cfg_route_table                 (cfg_route_table),
      .route_state                     (route_state),
      .ingress_queue_valid             (ingress_queue_valid),
      .ingress_queue_desc              (ingress_queue_desc),
      .queue_ingress_ready             (queue_ingress_ready),
      .ingress_cfg_valid               (ingress_cfg_valid),
      .ingress_cfg_hdr                 (ingress_cfg_hdr),
      .ingress_cfg_data                (ingress_cfg_data),
      .cfg_ingress_ready               (cfg_ingress_ready),
      .cfg_ingress_done                (cfg_ingress_done),
      .ingress_msg_valid               (ingress_msg_valid),
      .ingress_msg_hdr                 (ingress_msg_hdr),
      .ingress_msg_data                (ingress_msg_data),
      .msg_ingress_ready               (msg_ingress_ready),
      .check_reader_free_valid         (check_free_valid),
      .check_reader_free_hdr_index     (check_free_hdr_index),
      .check_reader_free_group_index   (check_free_group_index),
      .ingress_tracker_cpl_valid       (ingress_tracker_cpl_valid),
      .ingress_tracker_cpl_requester_id(ingress_tracker_cpl_requester_id),
      .ingress_tracker_cpl_tag         (ingress_tracker_cpl_tag),
      .ingress_tracker_cpl_last        (ingress_tracker_cpl_last),
      .ingress_tracker_cpl_owed_bytes  (ingress_tracker_cpl_owed_bytes),
      .ingress_tracker_cpl_owed_address(ingress_tracker_cpl_owed_address),
      .check_malformed                 (check_malformed),
      .check_poisoned                  (check_poisoned),
      .check_unsupported               (check_unsupported),
      .check_unexpected_completion     (check_unexpected_completion),
      .check_header_log                (ingress_header_log),
      .ingress_cfg_err_message         (ingress_cfg_err_message)
  );

  // Read transfers and free storage
  logic reader_group_read_q;
  group_index_t reader_group_index_q;
  logic [RX_GROUP_BITS-1:0] group_read_data;
  logic [SUB_BANKS-1:0] reader_payload_read_q;
  granule_addr_t [SUB_BANKS-1:0] reader_payload_addr_q;
  logic [SUB_BANKS-1:0][RX_GRANULE_BITS-1:0] payload_read_data;
  logic release_valid;
  tlp_class_e release_class;
  granule_count_t release_credits;

  pza_ingress_reader #(
      .SLOT (SLOT),
      .QUADS(QUADS)
  ) u_reader (
      .clk                          (clk),
      .rst_n                        (rst_n),
      .queue_ingress_xfer_valid     (queue_ingress_xfer_valid),
      .queue_ingress_xfer_desc      (queue_ingress_xfer_desc),
      .ingress_queue_xfer_ready     (ingress_queue_xfer_ready),
      .ingress_queue_xfer_lead      (ingress_queue_xfer_lead),
      .queue_ingress_free_valid     (queue_ingress_free_valid),
      .queue_ingress_free_desc      (queue_ingress_free_desc),
      .ingress_queue_free_ready     (ingress_queue_free_ready),
      .check_reader_free_valid      (check_free_valid),
      .check_reader_free_hdr_index  (check_free_hdr_index),
      .check_reader_free_group_index(check_free_group_index),
      .cfg_route_table              (cfg_route_table),
      .source_bandwidth             (route_state.bandwidth[SLOT]),
      .store_end_status             (end_status),
      .store_status_write           (status_write),
      .store_status_row             (status_row),
      .store_status_next            (status_next),
      .store_open_valid             (open_valid),
      .store_open_index             (open_index),
      .store_open_placed            (open_placed),
      .store_active_row             (active_row),
      .store_active_entries         (active_entries),
      .store_pending_valid          (pending_valid),
      .store_pending                (pending),
      .store_group_write_q5         (store_group_write),
      .store_group_index_q5         (store_group_index),
      .store_link_next_q5           (store_link_next),
      .reader_start_read_q          (reader_start_read),
      .reader_start_row_q           (reader_start_row),
      .store_reader_start_info      (start_info),
      .reader_count_read_q          (reader_count_read),
      .reader_count_row_q           (reader_count_row),
      .store_reader_count           (final_count),
      .reader_hdr_read              (reader_hdr_read),
      .reader_hdr_read_q            (reader_hdr_read_q),
      .reader_hdr_row_q             (reader_hdr_row_q),
      .hdr_read_data                (hdr_read_data),
      .reader_group_read_q          (reader_group_read_q),
      .reader_group_index_q         (reader_group_index_q),
      .group_read_data              (group_read_data),
      .reader_payload_read_q        (reader_payload_read_q),
      .reader_payload_addr_q        (reader_payload_addr_q),
      .payload_read_data            (payload_read_data),
      .reader_hdr_free_valid        (hdr_free_valid),
      .reader_hdr_free_index        (hdr_free_index),
      .reader_granule_free_valid    (granule_free_valid),
      .reader_granule_free_addr     (granule_free_addr),
      .reader_group_free_valid      (group_free_valid),
      .reader_group_free_index      (group_free_index),
      .reader_release_valid         (release_valid),
      .reader_release_class         (release_class),
      .reader_release_credits       (release_credits),
      .ingress_xbar_valid           (ingress_xbar_valid),
      .ingress_xbar_data            (ingress_xbar_data),
      .ingress_xbar_first           (ingress_xbar_first),
      .ingress_xbar_last            (ingress_xbar_last),
      .ingress_xbar_bad_end         (ingress_xbar_bad_end),
      .ingress_xbar_side            (ingress_xbar_side),
      .xbar_ingress_ready           (xbar_ingress_ready),
      .xbar_ingress_discard         (xbar_ingress_discard),
      .ingress_xbar_take            (ingress_xbar_take),
      .xbar_ingress_take_accept     (xbar_ingress_take_accept),
      .xbar_ingress_pending         (xbar_ingress_pending),
      .ingress_queue_ur_valid       (ingress_queue_ur_valid),
      .ingress_queue_ur_desc        (ingress_queue_ur_desc),
      .queue_ingress_ur_ready       (queue_ingress_ur_ready),
      .ingress_reader_state         (ingress_reader_state)
  );

  // Credits
  pza_ingress_credit #(
      .QUADS(QUADS)
  ) u_credit (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .active_quads              (active_quads),
      .link_down                 (link_dl_state != DL_ACTIVE),
      .hotplug_port_down         (hotplug_port_down),
      .link_ingress_fc_scaled    (link_ingress_fc_scaled),
      .store_overflow            (store_overflow),
      .store_consumed_hdr        (consumed_hdr),
      .store_consumed_data       (consumed_data),
      .store_released_hdr        (released_hdr),
      .store_released_data       (released_data),
      .reader_release_valid      (release_valid),
      .reader_release_class      (release_class),
      .reader_release_credits    (release_credits),
      .store_hdr_free_count      (hdr_free_count),
      .store_granule_free_count  (granule_free_count),
      .store_group_free_count    (group_free_count),
      .ingress_link_fc_init      (ingress_link_fc_init),
      .ingress_link_fc_allocated (ingress_link_fc_allocated),
      .credit_store_check        (credit_check),
      .credit_store_hdr_headroom (hdr_headroom),
      .credit_store_data_headroom(data_headroom)
  );

  // Drive the banks of each quad
  always_comb begin
    /* verilator lint_off WIDTHCONCAT */
    ingress_rx_mem_req = '0;
    /* verilator lint_on WIDTHCONCAT */
    for (int unsigned quad = 0; quad < QUADS; quad++) begin
      for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
        rx_hdr_mem_req_t request;
        request = '0;
        request.write = store_hdr_write[bank] && (store_hdr_row[bank][HDR_ROW_W-1-:2] == 2'(quad));
        request.write_addr = store_hdr_row[bank][RX_HDR_ADDR_W-1:0];
        request.write_data = store_hdr_data[bank];
        if (reader_hdr_read_q[bank]) begin
          request.read = (reader_hdr_row_q[HDR_ROW_W-1-:2] == 2'(quad));
          request.read_addr = reader_hdr_row_q[RX_HDR_ADDR_W-1:0];
        end else begin
          request.read = check_hdr_read_q[bank] && (check_hdr_row_q[HDR_ROW_W-1-:2] == 2'(quad));
          request.read_addr = check_hdr_row_q[RX_HDR_ADDR_W-1:0];
        end
        ingress_rx_mem_req[quad].hdr[bank] = request;
      end
      for (int unsigned bank = 0; bank < SUB_BANKS; bank++) begin
        rx_payload_mem_req_t request;
        request = '0;
        request.write = store_payload_write[bank] &&
            (store_payload_addr[bank][GRANULE_ADDR_W-1-:2] == 2'(quad));
        request.write_addr = store_payload_addr[bank][RX_SUB_ADDR_W-1:0];
        request.write_data = store_payload_data[bank];
        request.read = reader_payload_read_q[bank] &&
            (reader_payload_addr_q[bank][GRANULE_ADDR_W-1-:2] == 2'(quad));
        request.read_addr = reader_payload_addr_q[bank][RX_SUB_ADDR_W-1:0];
        ingress_rx_mem_req[quad].payload[bank] = request;
      end
      ingress_rx_mem_req[quad].group.write = store_group_write &&
          (store_group_index[GROUP_INDEX_W-1-:2] == 2'(quad));
      ingress_rx_mem_req[quad].group.write_addr = store_group_index[RX_GROUP_ADDR_W-1:0];
      ingress_rx_mem_req[quad].group.write_data = store_group_data;
      ingress_rx_mem_req[quad].group.read = reader_group_read_q &&
          (reader_group_index_q[GROUP_INDEX_W-1-:2] == 2'(quad));
      ingress_rx_mem_req[quad].group.read_addr = reader_group_index_q[RX_GROUP_ADDR_W-1:0];
    end
  end

  // Pick read data from the quad that was read
  logic [RX_HDR_BANKS-1:0][1:0] hdr_quad_q;
  logic [SUB_BANKS-1:0][1:0] payload_quad_q;
  logic [1:0] group_quad_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_quad_q <= '0;
      payload_quad_q <= '0;
      group_quad_q <= '0;
    end else begin
      for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
        hdr_quad_q[bank] <= reader_hdr_read_q[bank] ? reader_hdr_row_q[HDR_ROW_W-1-:2] :
            check_hdr_row_q[HDR_ROW_W-1-:2];
      end
      for (int unsigned bank = 0; bank < SUB_BANKS; bank++) begin
        payload_quad_q[bank] <= reader_payload_addr_q[bank][GRANULE_ADDR_W-1-:2];
      end
      group_quad_q <= reader_group_index_q[GROUP_INDEX_W-1-:2];
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < RX_HDR_BANKS; bank++) begin
      hdr_read_data[bank] = rx_ingress_mem_rsp[QUADS>1?hdr_quad_q[bank] : 0].hdr[bank];
    end
    for (int unsigned bank = 0; bank < SUB_BANKS; bank++) begin
      payload_read_data[bank] = rx_ingress_mem_rsp[QUADS>1?payload_quad_q[bank] : 0].payload[bank];
    end
    group_read_data = rx_ingress_mem_rsp[QUADS>1?group_quad_q : 0].group;
  end

  // Errors of this port
  always_comb begin
    ingress_error = '0;
    ingress_error.receiver_overflow = store_overflow;
    ingress_error.malformed = check_malformed || store_truncated;
    ingress_error.poisoned = check_poisoned;
    ingress_error.unsupported = check_unsupported;
    ingress_error.unexpected_completion = check_unexpected_completion;
  end

endmodule
