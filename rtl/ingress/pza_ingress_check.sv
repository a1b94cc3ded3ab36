// Check and route stage

module pza_ingress_check
  import pza_pkg::*;
  import pza_ingress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned QUADS = 4,
    localparam int unsigned HEADERS = QUADS * RX_HDR_ROWS * RX_HDR_BANKS,
    localparam int unsigned HDR_BANK_ROWS = QUADS * RX_HDR_ROWS
) (
    input logic clk,
    input logic rst_n,

    // In-order records from the write side
    input logic [RX_HDR_BANKS-1:0] store_record_push,
    input order_record_t [RX_HDR_BANKS-1:0] store_record,
    input end_status_t [2**$clog2(HEADERS)-1:0] store_end_status,

    // Port session
    input  logic port_closed,
    output logic ingress_hotplug_held,

    // Header bank reads, the reader goes first
    input logic [RX_HDR_BANKS-1:0] reader_hdr_read,
    output logic [RX_HDR_BANKS-1:0] check_hdr_read_q,
    output hdr_row_t check_hdr_row_q,
    input tlp_hdr_t [RX_HDR_BANKS-1:0] hdr_read_data,

    // First payload DW of consumed requests
    output logic [RX_HDR_BANKS-1:0] check_first_read,
    output hdr_row_t [RX_HDR_BANKS-1:0] check_first_row,
    input logic [RX_HDR_BANKS-1:0][DW_BITS-1:0] store_check_first_dw,

    // Routing inputs
    input route_table_t cfg_route_table,
    input route_state_t route_state,

    // Descriptors to the ordering queues
    output logic  ingress_queue_valid,
    output desc_t ingress_queue_desc,
    input  logic  queue_ingress_ready,

    // Configuration requests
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

    // Storage of TLPs dropped here, taken every cycle by the release queue
    output logic check_reader_free_valid,
    output hdr_index_t check_reader_free_hdr_index,
    output group_index_t check_reader_free_group_index,

    // Completions for the tracker
    output logic ingress_tracker_cpl_valid,
    output logic [15:0] ingress_tracker_cpl_requester_id,
    output logic [9:0] ingress_tracker_cpl_tag,
    output logic ingress_tracker_cpl_last,
    output logic [11:0] ingress_tracker_cpl_owed_bytes,
    output logic [6:0] ingress_tracker_cpl_owed_address,

    // Errors found in headers
    output logic check_malformed,
    output logic check_poisoned,
    output logic check_unsupported,
    output logic check_unexpected_completion,
    output header_log_t check_header_log,
    output logic [2:0] ingress_cfg_err_message
);

  localparam int unsigned PIPE_DEPTH = 4;
  localparam bit UPSTREAM = (SLOT == UPSTREAM_PORT);
  localparam int unsigned HEADER_INDEX_W = $clog2(HEADERS);
  localparam int unsigned PARSE_DEPTH = 5;
  localparam int unsigned RECORD_COUNT_W = $clog2(HEADERS + 1);

  // In-order records, one queue per header bank. Each record keeps port-down as
  // it stood when its header was stored, so a TLP that arrived for a down egress
  // is still refused when it is routed after that port is up again.
  typedef struct packed {
    order_record_t record;
    port_mask_t arrival_down;
  } queued_record_t;

  logic [RX_HDR_BANKS-1:0] record_valid;
  queued_record_t [RX_HDR_BANKS-1:0] queued;
  queued_record_t [RX_HDR_BANKS-1:0] arriving;
  logic [RX_HDR_BANKS-1:0] record_pop;
  // Records never outnumber the header rows, so the queues always take them
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RX_HDR_BANKS-1:0] record_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar bank = 0; bank < RX_HDR_BANKS; bank++) begin : g_records
    assign arriving[bank] = '{record: store_record[bank], arrival_down: route_state.down};

    pza_ingress_record_fifo #(
        .WIDTH($bits(queued_record_t)),
        .DEPTH(HDR_BANK_ROWS)
    ) u_records (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(store_record_push[bank]),
        .push_ready(record_push_ready[bank]),
        .push_data (arriving[bank]),
        .pop_valid (record_valid[bank]),
        .pop_ready (record_pop[bank]),
        .pop_data  (queued[bank])
    );
  end

  // Stage 0: take the next record in arrival order, the queues read in turn
  logic [HDR_BANK_W-1:0] next_bank_q;
  logic [2:0] reserved_q;
  logic cfg_block_q;
  logic take_ready;
  logic head_blocked;
  logic take;
  logic issue;
  logic pop_done;
  logic [2:0] reserved_next;
  order_record_t head_record;
  port_mask_t head_arrival_down;

  assign head_record = queued[next_bank_q].record;
  assign head_arrival_down = queued[next_bank_q].arrival_down;
  // Keep the reader's header read, which comes late, to the last gate of the take
  assign take_ready = record_valid[next_bank_q] && !cfg_block_q &&
      (!head_record.stored || reserved_q < 3'(PIPE_DEPTH));
  assign head_blocked = head_record.stored && reader_hdr_read[head_record.bank];
  assign take = take_ready && !head_blocked;
  assign issue = take && head_record.stored;

  // Read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RX_HDR_BANKS-1:0] issue_bank;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    record_pop = '0;
    record_pop[next_bank_q] = take;
    issue_bank = '0;
    issue_bank[head_record.bank] = issue;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_bank_q <= '0;
      reserved_q  <= '0;
    end else begin
      if (take) begin
        next_bank_q <= next_bank_q + 1'b1;
      end
      reserved_q <= reserved_next;
    end
  end

  assign reserved_next = reserved_q + 3'(issue) - 3'(pop_done);

  // Count old-session records of the upstream port, oldest first. A header
  // reaches the record queues PARSE_DEPTH cycles after its beat, so the window
  // stays open that long after the link returns and closes before the first
  // header of the new session arrives.
  logic [PARSE_DEPTH-1:0] down_history_q;
  logic session_ending;
  logic [RECORD_COUNT_W-1:0] waiting_q;
  logic [RECORD_COUNT_W-1:0] waiting_next;
  logic [RECORD_COUNT_W-1:0] stale_waiting_q;
  logic [2:0] stale_reserved_q;
  logic head_stale;

  assign session_ending = (down_history_q != '0);

  // Count the arrivals first and let the take pick the decrement last
  logic [RECORD_COUNT_W-1:0] waiting_arrived;
  logic [RECORD_COUNT_W-1:0] stale_waiting_taken;

  assign waiting_arrived = waiting_q + RECORD_COUNT_W'($countones(store_record_push));
  assign waiting_next = take ? waiting_arrived - 1'b1 : waiting_arrived;
  assign stale_waiting_taken = (stale_waiting_q != '0) ? stale_waiting_q - 1'b1 : stale_waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_history_q <= '0;
      waiting_q <= '0;
      stale_waiting_q <= '0;
      stale_reserved_q <= '0;
    end else begin
      down_history_q <= {down_history_q[PARSE_DEPTH-2:0], UPSTREAM && port_closed};
      waiting_q <= waiting_next;
      if (session_ending) begin
        stale_waiting_q  <= waiting_next;
        stale_reserved_q <= reserved_next;
      end else begin
        stale_waiting_q <= take ? stale_waiting_taken : stale_waiting_q;
        stale_reserved_q <= stale_reserved_q + 3'(issue && stale_waiting_q != '0) -
            3'(pop_done && stale_reserved_q != '0);
      end
    end
  end

  assign head_stale = session_ending || (stale_reserved_q != '0);
  assign ingress_hotplug_held = (UPSTREAM && port_closed) || head_stale || (stale_waiting_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_hdr_read_q <= '0;
    end else begin
      check_hdr_read_q <= '0;
      check_hdr_read_q[head_record.bank] <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      check_hdr_row_q <= head_record.row;
    end
  end

  // Stages 1 and 2: wait for the header bank
  typedef struct packed {
    hdr_index_t index;
    order_record_t record;
    port_mask_t arrival_down;
  } pipe_t;

  logic  [1:0] pipe_valid_q;
  pipe_t [1:0] pipe_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q[0], issue};
    end
  end

  always_ff @(posedge clk) begin
    pipe_q[0] <= '{
        index: make_hdr_index(head_record.row, head_record.bank),
        record: head_record,
        arrival_down: head_arrival_down
    };
    pipe_q[1] <= pipe_q[0];
  end

  // Stage 3: checks and route lookup
  tlp_hdr_t stage_hdr;
  logic route_valid;
  route_result_t route_result;
  tlp_hdr_t hdr_q3;
  pipe_t pipe_q3;
  port_mask_t route_down;

  assign stage_hdr  = hdr_read_data[hdr_index_bank(pipe_q[1].index)];
  assign route_down = route_state.down | pipe_q[1].arrival_down;

  pza_ingress_route #(
      .SLOT(SLOT)
  ) u_route (
      .clk               (clk),
      .rst_n             (rst_n),
      .check_route_valid (pipe_valid_q[1]),
      .check_route_hdr   (stage_hdr),
      .cfg_route_table   (cfg_route_table),
      .route_active      (route_state.active),
      .route_down        (route_down),
      .route_p2p_allow   (route_state.p2p_allow),
      .route_check_valid (route_valid),
      .route_check_result(route_result)
  );

  always_ff @(posedge clk) begin
    if (pipe_valid_q[1]) begin
      hdr_q3  <= stage_hdr;
      pipe_q3 <= pipe_q[1];
    end
  end

  // Hold routed headers for the action stage
  typedef struct packed {
    tlp_hdr_t hdr;
    pipe_t pipe;
    route_result_t result;
    logic cut_through;
  } routed_t;

  logic routed_valid;
  routed_t routed;
  // Headers are issued only against free places, so the queue always takes them
  /* verilator lint_off UNUSEDSIGNAL */
  logic routed_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  routed_t routed_push;

  always_comb begin
    routed_push.hdr = hdr_q3;
    routed_push.pipe = pipe_q3;
    routed_push.result = route_result;
    routed_push.cut_through = (route_result.kind == ROUTE_PORT) &&
        (route_state.bandwidth[SLOT] >= port_bandwidth(route_state.bandwidth, route_result.egress));
  end

  pza_fifo #(
      .WIDTH($bits(routed_t)),
      .DEPTH(PIPE_DEPTH)
  ) u_routed (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(route_valid),
      .push_ready(routed_push_ready),
      .push_data (routed_push),
      .pop_valid (routed_valid),
      .pop_ready (pop_done),
      .pop_data  (routed)
  );

  // Stage 4: act on the head once its end is known
  typedef enum logic [2:0] {
    ACT_START,
    ACT_WAIT_END,
    ACT_READ_FIRST,
    ACT_READ_DATA,
    ACT_SEND,
    ACT_WAIT_CFG
  } action_state_e;

  action_state_e state_q;
  logic sent_q;
  end_status_t status;
  logic tlp_good;
  logic tlp_bad;
  tlp_hdr_t hdr;
  route_result_t result;
  hdr_index_t index;
  logic [HDR_BANK_W-1:0] head_bank;
  logic [10:0] payload_dw;
  logic is_cpl;

  assign hdr = routed.hdr;
  assign result = routed.result;
  assign index = routed.pipe.index;
  assign head_bank = hdr_index_bank(index);

  assign status = store_end_status[HEADER_INDEX_W'(index)];
  assign tlp_good = status.done && status.link_good && status.length_ok && !status.overflow;
  assign tlp_bad = status.done && !tlp_good;
  assign payload_dw = stored_payload_dw(hdr_has_data(hdr), hdr[0][9:0], hdr_td(hdr));
  assign is_cpl = (result.tlp_class == CLASS_CPL);

  // Descriptor of the head
  desc_t head_desc;

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    logic [12:0] byte_count;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [1:0] byte_offset;
    logic memory_read;
    head_desc = '0;
    head_desc.hdr_index = index;
    head_desc.group_index = routed.pipe.record.group_row;
    head_desc.route = result.kind;
    head_desc.egress = result.egress;
    head_desc.tlp_class = result.tlp_class;
    head_desc.payload_dw = payload_dw;
    head_desc.digest = hdr_td(hdr);
    head_desc.rows = (payload_dw == '0) ? 6'd1 : 6'((payload_dw + 11'd31) >> 5);
    head_desc.relaxed_order = hdr_attr(hdr) [1];
    head_desc.id_based_order = hdr_attr(hdr) [2];
    head_desc.pass_posted = is_cpl &&
        (hdr_attr(hdr) [1] || (!hdr_has_data(hdr) && hdr_cpl_status(hdr) == CPL_SC));
    head_desc.cut_through = routed.cut_through;
    head_desc.convert_type0 = result.convert_type0;
    head_desc.poisoned = hdr_ep(hdr);
    head_desc.synth_status = CPL_UR;
    head_desc.intx_op = result.intx_op;
    head_desc.intx_pin = result.intx_pin;

    // Answer fields for an Unsupported Request completion
    memory_read = (hdr_type(hdr) == TYPE_MEM || hdr_type(hdr) == TYPE_MEM_LOCKED) &&
        !hdr_has_data(hdr);
    byte_count = request_byte_count(hdr_length(hdr), hdr_first_be(hdr), hdr_last_be(hdr));
    // A byte count of 4,096 is sent as 0
    byte_offset = first_byte_offset(hdr_first_be(hdr));
    head_desc.cpl_info.requester_id = hdr_requester_id(hdr);
    head_desc.cpl_info.tag = hdr_request_tag(hdr);
    head_desc.cpl_info.tc = hdr_tc(hdr);
    head_desc.cpl_info.attr = hdr_attr(hdr);
    head_desc.cpl_info.lower_address = memory_read ? {hdr_address(hdr) [6:2], byte_offset} : 7'd0;
    head_desc.cpl_info.byte_count = memory_read ? byte_count[11:0] : 12'd4;
    head_desc.cpl_info.locked = (hdr_type(hdr) == TYPE_MEM_LOCKED);
  end

  // Output registers
  logic queue_load;
  logic cfg_load;
  logic msg_load;
  logic free_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ingress_queue_valid <= 1'b0;
      ingress_cfg_valid <= 1'b0;
      ingress_msg_valid <= 1'b0;
      check_reader_free_valid <= 1'b0;
    end else begin
      if (queue_load) begin
        ingress_queue_valid <= 1'b1;
      end else if (queue_ingress_ready) begin
        ingress_queue_valid <= 1'b0;
      end
      if (cfg_load) begin
        ingress_cfg_valid <= 1'b1;
      end else if (cfg_ingress_ready) begin
        ingress_cfg_valid <= 1'b0;
      end
      if (msg_load) begin
        ingress_msg_valid <= 1'b1;
      end else if (msg_ingress_ready) begin
        ingress_msg_valid <= 1'b0;
      end
      check_reader_free_valid <= free_load;
    end
  end

  always_ff @(posedge clk) begin
    if (queue_load) begin
      ingress_queue_desc <= head_desc;
    end
    if (cfg_load) begin
      ingress_cfg_hdr  <= hdr;
      ingress_cfg_data <= store_check_first_dw[head_bank];
    end
    if (msg_load) begin
      ingress_msg_hdr  <= hdr;
      ingress_msg_data <= store_check_first_dw[head_bank];
    end
    if (free_load) begin
      check_reader_free_hdr_index   <= head_desc.hdr_index;
      check_reader_free_group_index <= head_desc.group_index;
    end
  end

  logic queue_free;
  logic cfg_free;
  logic msg_free;

  assign queue_free = !ingress_queue_valid || queue_ingress_ready;
  assign cfg_free   = !ingress_cfg_valid || cfg_ingress_ready;
  assign msg_free   = !ingress_msg_valid || msg_ingress_ready;

  // Act on the head
  logic report;
  logic needs_data;
  logic to_queue;
  logic cfg_write_head;

  assign to_queue = (result.kind == ROUTE_PORT) || (result.kind == ROUTE_BROADCAST) ||
      (result.kind == ROUTE_UNSUPPORTED);

  // A broadcast PME_Turn_Off also goes to the configuration unit, which starts
  // the PME_TO_Ack gather from it
  logic turn_off_head;

  assign turn_off_head = UPSTREAM && (result.kind == ROUTE_BROADCAST) && (hdr_type(
      hdr
  ) [4:3] == 2'b10) && (hdr_message_code(
      hdr
  ) == MSG_PME_TURN_OFF);
  assign needs_data = (result.kind == ROUTE_CONFIG) || (result.kind == ROUTE_MESSAGE);
  assign cfg_write_head = routed.pipe.record.cfg_write;

  always_comb begin
    queue_load = 1'b0;
    cfg_load = 1'b0;
    msg_load = 1'b0;
    free_load = 1'b0;
    pop_done = 1'b0;
    report = 1'b0;
    check_first_read = '0;
    check_first_row = '0;
    check_first_row[head_bank] = hdr_index_row(index);
    case (state_q)
      ACT_START: begin
        if (routed_valid) begin
          if (head_stale) begin
            free_load = status.done;
            pop_done  = free_load;
          end else if (tlp_good && !needs_data) begin
            // A head that has already ended good leaves at once, so stored
            // TLPs pass at one a cycle
            if (to_queue) begin
              queue_load = queue_free && (msg_free || !turn_off_head);
              free_load = queue_load && (result.kind == ROUTE_UNSUPPORTED);
              msg_load = queue_load && turn_off_head;
              pop_done = queue_load;
              report = queue_load;
            end else begin
              free_load = 1'b1;
              pop_done = 1'b1;
              report = 1'b1;
            end
          end else if (routed.cut_through && !tlp_bad) begin
            queue_load = queue_free;
          end
        end
      end
      ACT_WAIT_END: begin
        if (head_stale) begin
          // A stale TLP already sent cut-through is freed by its transfer
          if (sent_q) begin
            pop_done = status.done;
          end else begin
            free_load = status.done;
            pop_done  = free_load;
          end
        end else if (tlp_bad) begin
          // A forwarded TLP ends bad in the transfer, which frees it
          if (sent_q) begin
            pop_done = 1'b1;
          end else begin
            free_load = 1'b1;
            pop_done  = 1'b1;
          end
        end else if (tlp_good && !needs_data) begin
          if (to_queue && !sent_q) begin
            queue_load = queue_free && (msg_free || !turn_off_head);
            free_load = queue_load && (result.kind == ROUTE_UNSUPPORTED);
            msg_load = queue_load && turn_off_head;
            pop_done = queue_load;
            report = queue_load;
          end else if (to_queue) begin
            msg_load = turn_off_head && msg_free;
            pop_done = msg_free || !turn_off_head;
            report   = pop_done;
          end else begin
            free_load = 1'b1;
            pop_done = 1'b1;
            report = 1'b1;
          end
        end
      end
      ACT_READ_FIRST: begin
        check_first_read[head_bank] = 1'b1;
      end
      ACT_SEND: begin
        if (head_stale) begin
          free_load = 1'b1;
          pop_done  = 1'b1;
        end else begin
          if (result.kind == ROUTE_CONFIG) begin
            cfg_load = cfg_free;
          end else begin
            msg_load = msg_free;
          end
          free_load = cfg_load || msg_load;
          report = free_load;
          pop_done = free_load && !(cfg_write_head && result.kind == ROUTE_CONFIG);
        end
      end
      ACT_WAIT_CFG: begin
        pop_done = cfg_ingress_done;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ACT_START;
      sent_q  <= 1'b0;
    end else begin
      case (state_q)
        ACT_START: begin
          if (routed_valid && !pop_done && !head_stale && (tlp_good ? needs_data :
                                            (!routed.cut_through || tlp_bad || queue_free))) begin
            state_q <= ACT_WAIT_END;
            sent_q  <= routed.cut_through && !tlp_bad;
          end
        end
        ACT_WAIT_END: begin
          if (pop_done) begin
            state_q <= ACT_START;
            sent_q  <= 1'b0;
          end else if (tlp_good && needs_data && !head_stale) begin
            state_q <= ACT_READ_FIRST;
          end
        end
        ACT_READ_FIRST: state_q <= ACT_READ_DATA;
        ACT_READ_DATA: state_q <= ACT_SEND;
        ACT_SEND: begin
          if (pop_done) begin
            state_q <= ACT_START;
          end else if (free_load) begin
            state_q <= ACT_WAIT_CFG;
          end
        end
        ACT_WAIT_CFG: begin
          if (cfg_ingress_done) begin
            state_q <= ACT_START;
          end
        end
        default: state_q <= ACT_START;
      endcase
    end
  end

  // Hold later headers behind a configuration write until it commits
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_block_q <= 1'b0;
    end else if (take && head_record.cfg_write && UPSTREAM) begin
      cfg_block_q <= 1'b1;
    end else if (pop_done && cfg_write_head) begin
      cfg_block_q <= 1'b0;
    end
  end

  // Errors, error messages and tracker reports of good TLPs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_malformed <= 1'b0;
      check_poisoned <= 1'b0;
      check_unsupported <= 1'b0;
      check_unexpected_completion <= 1'b0;
      check_header_log <= '0;
      ingress_cfg_err_message <= '0;
      ingress_tracker_cpl_valid <= 1'b0;
    end else begin
      logic length_error;
      length_error = pop_done && !head_stale && status.done && status.link_good &&
          !status.length_ok && !status.overflow;
      check_malformed <= (report && result.malformed) || length_error;
      check_poisoned <= report && result.poisoned && !result.malformed;
      check_unsupported <= report && result.unsupported;
      check_unexpected_completion <= report && result.unexpected_completion;
      check_header_log.valid <= (report && (result.malformed || result.poisoned ||
                                            result.unsupported || result.unexpected_completion)) ||
          length_error;
      check_header_log.hdr <= hdr;
      ingress_cfg_err_message <= report ? result.error_message : '0;
      ingress_tracker_cpl_valid <= !UPSTREAM && report && is_cpl && !result.malformed;
    end
  end

  always_ff @(posedge clk) begin
    logic [12:0] carried;
    logic [12:0] count;
    carried = {hdr_length(hdr), 2'b00} - 13'(hdr_cpl_lower_address(hdr) [1:0]);
    count   = (hdr_cpl_byte_count(hdr) == '0) ? 13'h1000 : {1'b0, hdr_cpl_byte_count(hdr)};
    if (report) begin
      ingress_tracker_cpl_requester_id <= hdr_cpl_requester_id(hdr);
      ingress_tracker_cpl_tag <= hdr_cpl_tag(hdr);
      ingress_tracker_cpl_last <= !hdr_has_data(hdr) || (count <= carried);
      ingress_tracker_cpl_owed_bytes <= 12'(count - carried);
      ingress_tracker_cpl_owed_address <= hdr_cpl_lower_address(hdr) + carried[6:0];
    end
  end

endmodule
