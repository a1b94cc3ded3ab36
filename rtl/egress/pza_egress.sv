// Egress transaction layer

module pza_egress
  import pza_pkg::*;
  import pza_egress_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    parameter int unsigned DW = slot_dw(SLOT),
    localparam int unsigned BITS = DW * DW_BITS,
    localparam int unsigned DW_INDEX_W = $clog2(DW),
    localparam int unsigned JOIN_BITS = next_beat_dw(DW) * DW_BITS
) (
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Staged packets from the crossbar
    input logic xbar_egress_valid,
    input logic [BITS-1:0] xbar_egress_data,
    input logic xbar_egress_first,
    input logic xbar_egress_last,
    input logic xbar_egress_bad_end,
    input xbar_side_t xbar_egress_side,
    output logic egress_xbar_ready,
    input logic xbar_egress_next_valid,
    input logic [JOIN_BITS-1:0] xbar_egress_next_data,
    input xbar_side_t xbar_egress_next_side,
    output logic egress_xbar_next_ready,

    // Takes the crossbar output discarded while this port was down
    input logic xbar_egress_discard_valid,
    input tlp_class_e xbar_egress_discard_class,
    input logic [DATA_CREDIT_W-1:0] xbar_egress_discard_credits,

    // TLPs to the link layer
    output logic egress_link_valid,
    output logic [BITS-1:0] egress_link_data,
    output logic egress_link_start,
    output logic [DW_INDEX_W-1:0] egress_link_start_dw,
    output logic egress_link_end,
    output logic [DW_INDEX_W-1:0] egress_link_end_dw,
    output logic egress_link_bad_end,
    output logic egress_link_close,
    output logic egress_link_close_bad,
    input logic link_egress_ready,
    input logic link_egress_pack,

    // Partner credits from the link layer
    input fc_credit_set_t link_egress_fc_limit,
    input logic link_egress_fc_valid,
    input dl_state_e link_dl_state,

    // Scheduler
    output fc_credit_set_t egress_sched_credit,
    output logic [NUM_CLASSES-1:0] egress_sched_class_open,
    output sched_req_t egress_sched_local_req,
    input logic sched_egress_local_accept,
    // Rows are the crossbar's business, and the INTx pin is read from the crossing packet.
    /* verilator lint_off UNUSEDSIGNAL */
    input sched_book_t sched_book,
    /* verilator lint_on UNUSEDSIGNAL */

    // Local TLP sources
    input logic queue_egress_ur_valid,
    input cpl_gen_t queue_egress_ur,
    output logic egress_queue_ur_ready,
    input logic cfg_egress_valid,
    input local_tlp_t cfg_egress_tlp,
    output logic egress_cfg_ready,
    input logic [15:0] cfg_egress_completer_id,

    // Tracker of requests sent on a downstream link
    output logic egress_tracker_alloc_valid,
    output logic egress_tracker_release_valid,
    output cpl_info_t egress_tracker_info,
    output port_t egress_tracker_source,
    input logic [8:0] tracker_egress_free_count,

    // Port-down handling
    input  logic hotplug_port_down,
    input  logic hotplug_upstream_discard,
    output logic egress_hotplug_stopped,

    // Status and counters
    output logic egress_cfg_pme_turn_off_sent,
    output logic egress_cfg_poisoned_request,
    output count_event_t egress_count
);

  localparam bit TRACKED = (SLOT != 0);
  localparam bit AGGREGATES = (SLOT == 0);

  logic [5:0] beat_dw;
  logic upstream_discard;
  logic discard;
  logic link_lost;
  logic book_local;
  logic [2:0] book_hdr_credits;
  logic [1:0] finish_count;
  logic [BOOKED_W-1:0] booked_q;
  logic stale_q;
  logic return_epoch;
  logic [NUM_CLASSES-1:0] class_open;
  logic intx_decide_valid;
  port_t intx_decide_source;
  intx_op_e intx_decide_op;
  logic [1:0] intx_decide_pin;
  logic [INTX_WIRES-1:0] intx_send_wires;
  logic intx_send_assert;
  logic local_valid;
  local_tlp_t local_tlp;
  logic local_pop;
  logic return_valid;
  tlp_class_e return_class;
  logic [2:0] return_hdr;
  logic [DATA_CREDIT_W-1:0] return_data;
  logic epoch;
  logic posted_start;
  logic posted_nullified;
  logic posted_room;
  logic np_booked;
  logic np_arrived;
  logic np_discarded;
  logic tx_idle;
  logic stopped_q;
  logic link_take;
  logic start_ep;
  logic [3:0] start_type;
  logic start_poisoned_request;
  logic start_ends_here;
  logic close_poisoned_request;
  logic poisoned_pending_q;
  logic poisoned_request_q;

  assign beat_dw = strapped_dw(strap_lane_mode, SLOT);
  assign upstream_discard = AGGREGATES && hotplug_upstream_discard;
  assign discard = hotplug_port_down || upstream_discard;
  assign link_lost = discard && link_dl_state != DL_ACTIVE;

  // Aggregate INTx wires where TLPs are merged for transmission
  if (AGGREGATES) begin : g_intx
    pza_egress_intx u_intx (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear_all    (upstream_discard),
        .decide_valid (intx_decide_valid),
        .decide_source(intx_decide_source),
        .decide_op    (intx_decide_op),
        .decide_pin   (intx_decide_pin),
        .send_wires   (intx_send_wires),
        .send_assert  (intx_send_assert)
    );
  end else begin : g_no_intx
    // Only the upstream egress decides INTx messages
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_intx;
    assign unused_intx = ^{intx_decide_valid, intx_decide_source, intx_decide_op, intx_decide_pin};
    /* verilator lint_on UNUSEDSIGNAL */
    assign intx_send_wires = '0;
    assign intx_send_assert = 1'b0;
  end

  // Count bookings not yet sent, returned or discarded by the crossbar
  assign book_local = sched_book.requester == 4'(LOCAL_REQUESTER);
  assign book_hdr_credits = booked_hdr_credits(sched_book.intx_op);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      booked_q <= '0;
    end else if (sched_book.valid || finish_count != '0 || xbar_egress_discard_valid) begin
      booked_q <= booked_q + BOOKED_W'(sched_book.valid) - BOOKED_W'(finish_count)
          - BOOKED_W'(xbar_egress_discard_valid);
    end
  end

  // Mark the outstanding bookings stale when the partner limits restart. The
  // classes stay closed until the old session's bookings are gone, so every
  // outstanding booking belongs to one session and a single flag serves every
  // return.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= 1'b0;
    end else if (!link_egress_fc_valid || booked_q == '0) begin
      stale_q <= !link_egress_fc_valid && (booked_q != '0 || sched_book.valid);
    end
  end

  assign return_epoch = stale_q ? !epoch : epoch;
  assign egress_sched_class_open = class_open & ~{NUM_CLASSES{stale_q}};

  // Account partner credits
  assign np_booked = TRACKED && sched_book.valid && !book_local && sched_book.tlp_class == CLASS_NP;
  assign np_discarded = TRACKED && xbar_egress_discard_valid
      && xbar_egress_discard_class == CLASS_NP;

  pza_egress_credit #(
      .TRACKED(TRACKED)
  ) u_credit (
      .clk               (clk),
      .rst_n             (rst_n),
      .fc_limit          (link_egress_fc_limit),
      .fc_valid          (link_egress_fc_valid),
      .port_down         (discard),
      .debit_valid       (sched_book.valid),
      .debit_class       (sched_book.tlp_class),
      .debit_hdr         (book_hdr_credits),
      .debit_data        (sched_book.data_credits),
      .return_valid      (return_valid),
      .return_class      (return_class),
      .return_hdr        (return_hdr),
      .return_data       (return_data),
      .discard_valid     (xbar_egress_discard_valid),
      .discard_class     (xbar_egress_discard_class),
      .discard_data      (xbar_egress_discard_credits),
      .return_epoch      (return_epoch),
      .epoch             (epoch),
      .posted_start      (posted_start),
      .posted_nullified  (posted_nullified),
      .posted_room       (posted_room),
      .np_booked         (np_booked),
      .np_arrived        (np_arrived),
      .np_discarded      (np_discarded),
      .tracker_alloc     (egress_tracker_alloc_valid),
      .tracker_free_count(tracker_egress_free_count),
      .credit            (egress_sched_credit),
      .class_open        (class_open)
  );

  // Collect local TLPs
  pza_egress_local #(
      .AGGREGATES(AGGREGATES)
  ) u_local (
      .clk                  (clk),
      .rst_n                (rst_n),
      .queue_egress_ur_valid(queue_egress_ur_valid),
      .queue_egress_ur      (queue_egress_ur),
      .egress_queue_ur_ready(egress_queue_ur_ready),
      .cfg_egress_valid     (cfg_egress_valid),
      .cfg_egress_tlp       (cfg_egress_tlp),
      .egress_cfg_ready     (egress_cfg_ready),
      .completer_id         (cfg_egress_completer_id),
      .drop_all             (upstream_discard),
      .drop_unsupported     (hotplug_port_down),
      .local_req            (egress_sched_local_req),
      .local_accept         (sched_egress_local_accept),
      .head_valid           (local_valid),
      .head_tlp             (local_tlp),
      .head_pop             (local_pop)
  );

  // Merge and send
  pza_egress_tx #(
      .SLOT(SLOT),
      .DW  (DW)
  ) u_tx (
      .clk                  (clk),
      .rst_n                (rst_n),
      .beat_dw              (beat_dw),
      .discard              (discard),
      .link_lost            (link_lost),
      .idle                 (tx_idle),
      .finish_count         (finish_count),
      .xbar_valid           (xbar_egress_valid),
      .xbar_data            (xbar_egress_data),
      .xbar_first           (xbar_egress_first),
      .xbar_last            (xbar_egress_last),
      .xbar_bad_end         (xbar_egress_bad_end),
      .xbar_side            (xbar_egress_side),
      .xbar_ready           (egress_xbar_ready),
      .xbar_next_valid      (xbar_egress_next_valid),
      .xbar_next_data       (xbar_egress_next_data),
      .xbar_next_side       (xbar_egress_next_side),
      .xbar_next_ready      (egress_xbar_next_ready),
      .local_valid          (local_valid),
      .local_tlp            (local_tlp),
      .local_pop            (local_pop),
      .intx_decide_valid    (intx_decide_valid),
      .intx_decide_source   (intx_decide_source),
      .intx_decide_op       (intx_decide_op),
      .intx_decide_pin      (intx_decide_pin),
      .intx_send_wires      (intx_send_wires),
      .intx_send_assert     (intx_send_assert),
      .intx_requester_id    (cfg_egress_completer_id),
      .posted_room          (posted_room),
      .link_valid           (egress_link_valid),
      .link_data            (egress_link_data),
      .link_start           (egress_link_start),
      .link_start_dw        (egress_link_start_dw),
      .link_end             (egress_link_end),
      .link_end_dw          (egress_link_end_dw),
      .link_bad_end         (egress_link_bad_end),
      .link_close           (egress_link_close),
      .link_close_bad       (egress_link_close_bad),
      .link_ready           (link_egress_ready),
      .link_pack            (link_egress_pack),
      .return_valid         (return_valid),
      .return_class         (return_class),
      .return_hdr           (return_hdr),
      .return_data          (return_data),
      .posted_start         (posted_start),
      .posted_nullified     (posted_nullified),
      .np_arrived           (np_arrived),
      .tracker_alloc_valid  (egress_tracker_alloc_valid),
      .tracker_release_valid(egress_tracker_release_valid),
      .tracker_info         (egress_tracker_info),
      .tracker_source       (egress_tracker_source),
      .pme_turn_off_sent    (egress_cfg_pme_turn_off_sent),
      .count                (egress_count)
  );

  // Report stopped once nothing is booked, staged or on its way out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= discard && booked_q == '0 && tx_idle && !sched_book.valid;
    end
  end

  assign egress_hotplug_stopped = stopped_q;

  // Report each poisoned request the link layer takes with a good end. The
  // header is read from the stream at its start, so packed, local and cut-off
  // TLPs need no tracking of their own.
  assign link_take = egress_link_valid && link_egress_ready;
  assign start_ep = egress_link_data[egress_link_start_dw*DW_BITS+14];
  assign start_type = egress_link_data[egress_link_start_dw*DW_BITS+25+:4];
  assign start_poisoned_request = start_ep && start_type != 4'b0101;
  assign start_ends_here = egress_link_start && egress_link_end_dw >= egress_link_start_dw;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_pending_q <= 1'b0;
    end else if (link_take && egress_link_start) begin
      poisoned_pending_q <= start_poisoned_request;
    end
  end

  // A closed TLP started in an earlier beat. One status report covers both ends of a beat.
  assign close_poisoned_request = link_take && egress_link_close && !egress_link_close_bad &&
      poisoned_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poisoned_request_q <= 1'b0;
    end else begin
      poisoned_request_q <= close_poisoned_request || link_take && egress_link_end &&
          !egress_link_bad_end && (start_ends_here ? start_poisoned_request : poisoned_pending_q);
    end
  end

  assign egress_cfg_poisoned_request = poisoned_request_q;

endmodule
