// Ordering queues

module pza_queue
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter int unsigned SLOT = 0
) (
    input logic clk,
    input logic rst_n,
    input lane_mode_e strap_lane_mode,

    // Descriptors from the ingress
    input  logic  ingress_queue_valid,
    input  desc_t ingress_queue_desc,
    output logic  queue_ingress_ready,

    // Requests to every egress tree, the requests that follow an accept, and
    // accepted grants
    output sched_req_t [NUM_PORTS-1:0] queue_sched_req,
    output sched_req_t [NUM_PORTS-1:0] queue_sched_req_taken,
    input port_mask_t sched_queue_accept,
    input logic ingress_queue_xfer_lead,

    // Transfers handed to the ingress reader
    output logic  queue_ingress_xfer_valid,
    output desc_t queue_ingress_xfer_desc,
    input  logic  ingress_queue_xfer_ready,

    // Storage release
    output logic  queue_ingress_free_valid,
    output desc_t queue_ingress_free_desc,
    input  logic  ingress_queue_free_ready,

    // Non-posted requests the reader released or lost at a down output
    input  logic  ingress_queue_ur_valid,
    // Only the completion fields of a released request are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  desc_t ingress_queue_ur_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic  queue_ingress_ur_ready,

    // UR answers for this port's own egress
    output logic queue_egress_ur_valid,
    output cpl_gen_t queue_egress_ur,
    input logic egress_queue_ur_ready,

    // Port-down handling
    input port_mask_t hotplug_queue_drain,
    input logic hotplug_queue_intx_clear,
    output port_mask_t queue_hotplug_empty,

    // Completer-abort answers from this port's tracker
    input logic tracker_queue_valid,
    input cpl_gen_t tracker_queue_cpl,
    output logic queue_tracker_ready
);

  localparam int unsigned HdrEntries = HDR_PER_QUAD * slot_quads(SLOT);
  localparam int unsigned Entries = HdrEntries + SYNTH_ENTRIES;
  localparam int unsigned EntryAddressW = $clog2(Entries);
  localparam bit BroadcastSlot = (SLOT == UPSTREAM_PORT);
  localparam int unsigned Handover = handover_bookings(SLOT);
  localparam int unsigned XferDepth = 2 ** $clog2(Handover);
  localparam int unsigned UrDepth = 4;
  localparam int unsigned UrCountW = $clog2(UrDepth + 1);
  localparam int unsigned LocalDepth = 4;
  localparam int unsigned FreeDepth = 4;
  localparam int unsigned FreeCountW = $clog2(FreeDepth + 1);
  localparam int unsigned PortIndexW = $clog2(NUM_PORTS);

  // Pop engine actions
  typedef enum logic [1:0] {
    ACTION_NONE = 2'd0,
    ACTION_TRANSFER = 2'd1,
    ACTION_DISCARD = 2'd2,
    ACTION_RETIRE = 2'd3
  } action_e;

  port_mask_t downstream_active;
  port_mask_t drain_q;

  // Enqueue side
  logic enqueue_synthesized;
  logic [SYNTH_ENTRIES-1:0] synth_release;
  logic enqueue_valid;
  logic [NUM_LISTS-1:0] enqueue_append;
  hdr_index_t enqueue_index;
  entry_info_t enqueue_info;
  link_t [NUM_PORTS:0] enqueue_group_link;
  desc_t enqueue_desc;
  port_mask_t posted_enqueue;
  logic broadcast_enqueue;
  stamp_t [NUM_PORTS-1:0] posted_enqueue_count;

  // Lists
  logic read_valid;
  logic [NUM_LISTS-1:0] read_remove;
  logic read_fetch;
  logic [EntryAddressW-1:0] read_head;
  logic read_done_q;
  desc_t read_desc;
  hdr_index_t [NUM_LISTS-1:0] list_head_q;
  logic [NUM_LISTS-1:0] list_nonempty_q;
  entry_info_t [NUM_LISTS-1:0] list_head_info_q;
  logic [NUM_LISTS-1:0] list_nonempty_kept;
  entry_info_t [NUM_LISTS-1:0] list_head_info_kept;
  logic [NUM_LISTS-1:0] list_nonempty_taken;
  entry_info_t [NUM_LISTS-1:0] list_head_info_taken;
  logic [NUM_LISTS-1:0] list_nonempty_taken_twice;
  entry_info_t [NUM_LISTS-1:0] list_head_info_taken_twice;

  // Egress views and requests
  port_mask_t shown_prev_valid;
  source_e [NUM_PORTS-1:0] shown_prev_source;
  source_pick_t [NUM_PORTS-1:0] shown_prev_pick;
  port_mask_t posted_head_next;
  port_mask_t posted_leave;
  port_mask_t recent;
  port_mask_t broadcast_copy;
  port_mask_t broadcast_skip;
  port_mask_t broadcast_advance;
  logic broadcast_room;
  port_mask_t broadcast_waiting_q;
  port_mask_t broadcast_waiting_list_kept;
  request_info_t [NUM_PORTS-1:0] broadcast_request_kept;
  hdr_index_t [NUM_PORTS-1:0] broadcast_index_q;
  logic broadcast_served_q;
  hdr_index_t broadcast_oldest_index_q;
  logic [HANDOVER_W-1:0] copies_out_q;
  logic copy_take;

  // Pop engine
  logic accept_any;
  logic [PortIndexW-1:0] accept_egress;
  source_e accept_source;
  hdr_index_t [NUM_PORTS-1:0] shown_head;
  hdr_index_t accept_head;
  logic [HANDOVER_W-1:0] booked_q;
  logic [HANDOVER_W-1:0] booked_next;
  logic transfer_take;
  logic request_enable_taken;
  logic request_enable_idle;
  logic request_enable_kept;
  logic request_shown;
  logic retire_ready;
  logic retire_start;
  logic drain_start;
  logic [NUM_LISTS-1:0] drain_candidate;
  logic [LIST_W-1:0] drain_list;
  logic idle_pick_q;
  logic idle_retire_q;
  logic [LIST_W-1:0] idle_list_q;
  hdr_index_t idle_head;
  logic drain_still;
  logic [UrCountW-1:0] ur_reserved_q;
  logic ur_room;
  action_e action;
  action_e action_q;
  logic [PortIndexW-1:0] action_egress_q;
  logic action_copy_q;
  logic action_answer;
  logic action_answer_q;
  logic ur_release;
  logic [FreeCountW-1:0] free_reserved_q;
  logic free_room;
  logic free_release;
  logic free_push;
  logic free_pop;
  logic local_push;
  logic local_push_ready;
  logic local_valid;
  cpl_info_t local_info;
  logic local_move;
  logic drain_answer;
  logic answer_slot;
  logic released_pick;
  logic released_move;
  logic released_last_q;

  // Outputs toward the ingress and egress
  desc_t transfer_desc;
  logic transfer_push;
  logic transfer_bypass;
  logic transfer_queue_ready;
  logic transfer_queued_valid;
  desc_t transfer_queued_desc;
  logic transfer_head_load;
  logic transfer_head_valid_q;
  desc_t transfer_head_q;
  logic free_bypass;
  logic free_queue_ready;
  logic free_queued_valid;
  desc_t free_queued_desc;
  logic free_head_load;
  logic free_head_valid_q;
  desc_t free_head_q;
  // Room is reserved before each read, so the push side of both FIFOs is
  // always ready and its ready is checked only by assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  logic transfer_push_ready;
  cpl_gen_t ur_answer;
  logic ur_push;
  logic ur_push_ready;
  logic free_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic ur_pop;

  assign downstream_active = active_ports(strap_lane_mode) & ~port_mask_t'(1);

  // Take port-down a cycle late, so that no path starts at the port. Hot-plug
  // waits far longer than that before it reads the empty flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= hotplug_queue_drain;
    end
  end

  // Take descriptors, completer aborts and INTx clear markers
  pza_queue_enqueue #(
      .SLOT       (SLOT),
      .HDR_ENTRIES(HdrEntries)
  ) u_enqueue (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .ingress_queue_valid     (ingress_queue_valid),
      .ingress_queue_desc      (ingress_queue_desc),
      .queue_ingress_ready     (queue_ingress_ready),
      .tracker_queue_valid     (tracker_queue_valid),
      .tracker_queue_cpl       (tracker_queue_cpl),
      .queue_tracker_ready     (queue_tracker_ready),
      .hotplug_queue_intx_clear(hotplug_queue_intx_clear),
      .synth_release           (synth_release),
      .posted_enqueue_count    (posted_enqueue_count),
      .local_push_ready        (local_push_ready),
      .broadcast_room          (broadcast_room),
      .enqueue_valid           (enqueue_valid),
      .enqueue_append          (enqueue_append),
      .enqueue_index           (enqueue_index),
      .enqueue_info            (enqueue_info),
      .enqueue_group_link      (enqueue_group_link),
      .enqueue_desc            (enqueue_desc),
      .posted_enqueue          (posted_enqueue),
      .broadcast_enqueue       (broadcast_enqueue),
      .enqueue_synthesized     (enqueue_synthesized),
      .local_push              (local_push)
  );

  pza_queue_lists #(
      .ENTRIES(Entries)
  ) u_lists (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .enqueue_valid             (enqueue_valid),
      .enqueue_append            (enqueue_append),
      .enqueue_index             (enqueue_index),
      .enqueue_info              (enqueue_info),
      .enqueue_group_link        (enqueue_group_link),
      .enqueue_desc              (enqueue_desc),
      .read_valid                (read_valid),
      .read_remove               (read_remove),
      .read_fetch                (read_fetch),
      .read_head                 (read_head),
      .read_done_q               (read_done_q),
      .read_desc                 (read_desc),
      .list_head_q               (list_head_q),
      .list_nonempty_q           (list_nonempty_q),
      .list_head_info_q          (list_head_info_q),
      .list_nonempty_kept        (list_nonempty_kept),
      .list_head_info_kept       (list_head_info_kept),
      .list_nonempty_taken       (list_nonempty_taken),
      .list_head_info_taken      (list_head_info_taken),
      .list_nonempty_taken_twice (list_nonempty_taken_twice),
      .list_head_info_taken_twice(list_head_info_taken_twice),
      .broadcast_ports           (downstream_active),
      .broadcast_enqueue         (broadcast_enqueue),
      .broadcast_advance         (broadcast_advance),
      .broadcast_retire          (retire_start),
      .broadcast_room            (broadcast_room),
      .broadcast_waiting_q       (broadcast_waiting_q),
      .broadcast_waiting_kept    (broadcast_waiting_list_kept),
      .broadcast_request_kept    (broadcast_request_kept),
      .broadcast_index_q         (broadcast_index_q),
      .broadcast_served_q        (broadcast_served_q),
      .broadcast_oldest_index_q  (broadcast_oldest_index_q)
  );

  // Decode the accepted grant
  always_comb begin
    accept_any = sched_queue_accept != '0;
    accept_egress = '0;
    accept_source = SOURCE_POSTED;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      if (sched_queue_accept[egress]) begin
        accept_egress = PortIndexW'(egress);
        accept_source = shown_prev_source[egress];
      end
    end
  end

  // Serve broadcast copies and skip ports that will not take one
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_broadcast
    assign broadcast_copy[egress] = sched_queue_accept[egress]
        && shown_prev_pick[egress][SOURCE_BROADCAST];
    assign broadcast_skip[egress] = BroadcastSlot && broadcast_waiting_q[egress]
        && downstream_active[egress] && drain_q[egress]
        && !posted_head_next[egress] && !recent[egress];
  end

  assign broadcast_advance = broadcast_copy | broadcast_skip;

  // Count broadcast copies not yet handed to the reader, so the retire reaches
  // the reader behind every copy. The reader holds the retire until each copy
  // has been read. Every booking of the hand-over can be a copy.
  assign copy_take = transfer_take && queue_ingress_xfer_desc.route == ROUTE_BROADCAST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copies_out_q <= '0;
    end else if (broadcast_copy != '0 || copy_take) begin
      copies_out_q <= copies_out_q + HANDOVER_W'(broadcast_copy != '0) - HANDOVER_W'(copy_take);
    end
  end

  // Count bookings until the reader takes them. A request shown now can still
  // be accepted next cycle unless an accept arrived, which blocks the ingress for
  // a cycle, so it counts as booked. The enable is worked out with and without
  // an accept, and the accept selects one late.
  assign transfer_take = queue_ingress_xfer_valid && ingress_queue_xfer_ready;
  assign booked_next   = booked_q + HANDOVER_W'(accept_any) - HANDOVER_W'(transfer_take);

  always_comb begin
    request_shown = 1'b0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      request_shown = request_shown | queue_sched_req[egress].valid
          | queue_sched_req_taken[egress].valid;
    end
  end

  assign request_enable_taken = ingress_queue_xfer_lead
      && booked_q + 1'b1 - HANDOVER_W'(transfer_take) + HANDOVER_W'(request_shown)
      < HANDOVER_W'(Handover);
  assign request_enable_idle = ingress_queue_xfer_lead
      && booked_q - HANDOVER_W'(transfer_take) + HANDOVER_W'(request_shown)
      < HANDOVER_W'(Handover);
  assign request_enable_kept = accept_any ? request_enable_taken : request_enable_idle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      booked_q <= '0;
    end else if (accept_any || transfer_take) begin
      booked_q <= booked_next;
    end
  end

  // Per-egress ordering and requests
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_egress
    logic [NUM_CLASSES-1:0] class_nonempty_q;
    logic [NUM_CLASSES-1:0] class_nonempty_kept;
    entry_info_t [NUM_CLASSES-1:0] class_head_info_kept;
    logic [NUM_CLASSES-1:0] class_nonempty_taken;
    entry_info_t [NUM_CLASSES-1:0] class_head_info_taken;
    logic [NUM_CLASSES-1:0] class_nonempty_taken_twice;
    entry_info_t [NUM_CLASSES-1:0] class_head_info_taken_twice;
    logic broadcast_waiting_kept;
    logic accept_here;
    logic shown_valid_q;
    logic enqueue_here;
    localparam int unsigned PostedList = egress * NUM_CLASSES;

    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
      localparam int unsigned List = egress * NUM_CLASSES + class_index;
      assign class_nonempty_q[class_index] = list_nonempty_q[List];
      assign class_nonempty_kept[class_index] = list_nonempty_kept[List];
      assign class_head_info_kept[class_index] = list_head_info_kept[List];
      assign class_nonempty_taken[class_index] = list_nonempty_taken[List];
      assign class_head_info_taken[class_index] = list_head_info_taken[List];
      assign class_nonempty_taken_twice[class_index] = list_nonempty_taken_twice[List];
      assign class_head_info_taken_twice[class_index] = list_head_info_taken_twice[List];
    end

    assign broadcast_waiting_kept = BroadcastSlot && downstream_active[egress]
        && broadcast_waiting_list_kept[egress] && !broadcast_skip[egress];
    assign accept_here = sched_queue_accept[egress];

    assign posted_leave[egress] = broadcast_copy[egress] || broadcast_skip[egress]
        || read_remove[PostedList];

    pza_queue_egress #(
        .SLOT  (SLOT),
        .EGRESS(egress)
    ) u_egress (
        .clk(clk),
        .rst_n(rst_n),
        .posted_enqueue(posted_enqueue[egress]),
        .broadcast_enqueue(broadcast_enqueue && downstream_active[egress]),
        .posted_anonymous(enqueue_synthesized),
        .posted_requester(enqueue_info.order.requester_id),
        .posted_enqueue_count_q(posted_enqueue_count[egress]),
        .posted_leave(posted_leave[egress]),
        .posted_nonempty_q(class_nonempty_q[CLASS_P]),
        .posted_head_stamp_q(list_head_info_q[egress*NUM_CLASSES+int'(CLASS_P)].order.stamp),
        .class_nonempty_kept(class_nonempty_kept),
        .class_head_info_kept(class_head_info_kept),
        .class_nonempty_taken(class_nonempty_taken),
        .class_head_info_taken(class_head_info_taken),
        .class_nonempty_taken_twice(class_nonempty_taken_twice),
        .class_head_info_taken_twice(class_head_info_taken_twice),
        .broadcast_waiting_kept(broadcast_waiting_kept),
        .broadcast_request_kept(broadcast_request_kept[egress]),
        .broadcast_skip(broadcast_skip[egress]),
        .request_enable_taken(request_enable_taken),
        .request_enable_kept(request_enable_kept),
        .drain(drain_q[egress]),
        .accept(accept_here),
        .request_q(queue_sched_req[egress]),
        .request_taken_q(queue_sched_req_taken[egress]),
        .shown_valid_q(shown_valid_q),
        .shown_prev_valid_q(shown_prev_valid[egress]),
        .shown_prev_source_q(shown_prev_source[egress]),
        .shown_prev_pick_q(shown_prev_pick[egress]),
        .posted_head_next_q(posted_head_next[egress])
    );

    assign recent[egress] = shown_valid_q || shown_prev_valid[egress];

    // Nothing queued for this egress, the entry in the enqueue register included
    assign enqueue_here = enqueue_append[PostedList+:NUM_CLASSES] != '0
        || (broadcast_enqueue && downstream_active[egress]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_hotplug_empty[egress] <= 1'b1;
      end else begin
        queue_hotplug_empty[egress] <= !class_nonempty_q[CLASS_P] && !class_nonempty_q[CLASS_NP]
            && !class_nonempty_q[CLASS_CPL] && !enqueue_here
            && !(BroadcastSlot && downstream_active[egress] && broadcast_waiting_q[egress]);
      end
    end
  end

  // Find a drained list to empty
  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_drain
    localparam int unsigned Egress = list / NUM_CLASSES;
    localparam int unsigned ClassIndex = list % NUM_CLASSES;
    assign drain_candidate[list] = drain_q[Egress] && !recent[Egress]
        && list_nonempty_q[list] && (ClassIndex != int'(CLASS_P) || posted_head_next[Egress]);
  end

  always_comb begin
    drain_list = '0;
    for (int list = NUM_LISTS - 1; list >= 0; list--) begin
      if (drain_candidate[list]) drain_list = LIST_W'(list);
    end
  end

  // Pick the retire or the drained list a cycle ahead and check it again in
  // the read cycle. The descriptor RAM address and read enable fan out to every
  // macro, so only flops and the accept decode may reach them, and the RAM is
  // read for a pick even when the check then fails.
  assign ur_room = ur_reserved_q < UrCountW'(UrDepth);
  assign free_room = free_reserved_q < FreeCountW'(FreeDepth);
  assign retire_ready = BroadcastSlot && broadcast_served_q && copies_out_q == '0 && free_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_pick_q   <= 1'b0;
      idle_retire_q <= 1'b0;
      idle_list_q   <= '0;
    end else begin
      idle_pick_q   <= retire_ready || drain_candidate != '0;
      idle_retire_q <= retire_ready;
      if (!retire_ready && drain_candidate != '0) idle_list_q <= drain_list;
    end
  end

  always_comb begin
    drain_still = 1'b0;
    idle_head   = broadcast_oldest_index_q;
    for (int list = 0; list < NUM_LISTS; list++) begin
      if (idle_list_q == LIST_W'(list)) begin
        drain_still = drain_candidate[list];
        if (!idle_retire_q) idle_head = list_head_q[list];
      end
    end
  end

  // Find the head each egress showed, ready for its accept
  for (genvar egress = 0; egress < NUM_PORTS; egress++) begin : g_shown_head
    hdr_index_t [NUM_SOURCES-1:0] source_head;

    assign source_head[SOURCE_POSTED] = list_head_q[class_list(egress, CLASS_P)];
    assign source_head[SOURCE_NON_POSTED] = list_head_q[class_list(egress, CLASS_NP)];
    assign source_head[SOURCE_COMPLETION] = list_head_q[class_list(egress, CLASS_CPL)];
    assign source_head[SOURCE_BROADCAST] = broadcast_index_q[egress];

    always_comb begin
      shown_head[egress] = '0;
      for (int source = 0; source < NUM_SOURCES; source++) begin
        if (shown_prev_pick[egress][source]) shown_head[egress] |= source_head[source];
      end
    end
  end

  always_comb begin
    accept_head = '0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      if (sched_queue_accept[egress]) accept_head = accept_head | shown_head[egress];
    end
  end

  // Choose this cycle's read: accepted grant, broadcast retire or drain
  assign retire_start = !accept_any && idle_pick_q && idle_retire_q && retire_ready;
  assign drain_start = !accept_any && idle_pick_q && !idle_retire_q && ur_room && free_room
      && drain_still;
  assign read_fetch = accept_any || idle_pick_q;
  assign read_head = EntryAddressW'(accept_any ? accept_head : idle_head);

  assign read_valid = accept_any || retire_start || drain_start;

  always_comb begin
    action = ACTION_NONE;
    if (accept_any) action = ACTION_TRANSFER;
    else if (retire_start) action = ACTION_RETIRE;
    else if (drain_start) action = ACTION_DISCARD;
  end

  assign action_answer = !accept_any && int'(idle_list_q) % NUM_CLASSES == int'(CLASS_NP);

  // Decode the list each read takes its head from. The accept selects the
  // list its egress showed directly, without encoding the egress first.
  for (genvar list = 0; list < NUM_LISTS; list++) begin : g_remove
    localparam int unsigned Egress = list / NUM_CLASSES;
    localparam int unsigned ClassIndex = list % NUM_CLASSES;
    assign read_remove[list] = (sched_queue_accept[Egress]
        && shown_prev_pick[Egress][ClassIndex])
        || (drain_start && idle_list_q == LIST_W'(list));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      action_q <= ACTION_NONE;
      action_egress_q <= '0;
      action_copy_q <= 1'b0;
      action_answer_q <= 1'b0;
    end else begin
      action_q <= action;
      if (read_valid) begin
        action_egress_q <= accept_egress;
        action_copy_q   <= accept_any && accept_source == SOURCE_BROADCAST;
        action_answer_q <= action_answer;
      end
    end
  end

  // Reserve room in the UR and release FIFOs before each read, so neither waits
  assign drain_answer = action_q == ACTION_DISCARD && action_answer_q && !read_desc.synthesized;
  assign answer_slot = ur_room && !drain_start && !drain_answer;

  // Alternate the enqueue's unsupported requests with the reader's released
  // ones, so neither source can hold the other off
  assign released_pick = ingress_queue_ur_valid && (!local_valid || !released_last_q);
  assign released_move = released_pick && answer_slot;
  assign local_move = local_valid && answer_slot && !released_pick;
  assign queue_ingress_ur_ready = released_move;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_last_q <= 1'b0;
    end else if (local_move || released_move) begin
      released_last_q <= released_move;
    end
  end

  assign ur_pop = queue_egress_ur_valid && egress_queue_ur_ready;
  assign ur_release = action_q == ACTION_DISCARD && !drain_answer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ur_reserved_q <= '0;
    end else if (drain_start || local_move || released_move || ur_pop || ur_release) begin
      ur_reserved_q <= ur_reserved_q + UrCountW'(drain_start || local_move || released_move)
          - UrCountW'(ur_pop) - UrCountW'(ur_release);
    end
  end

  assign free_push = (action_q == ACTION_DISCARD && !read_desc.synthesized)
      || action_q == ACTION_RETIRE;
  assign free_pop = queue_ingress_free_valid && ingress_queue_free_ready;
  assign free_release = action_q == ACTION_DISCARD && read_desc.synthesized;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_reserved_q <= '0;
    end else if (drain_start || retire_start || free_pop || free_release) begin
      free_reserved_q <= free_reserved_q + FreeCountW'(drain_start || retire_start)
          - FreeCountW'(free_pop) - FreeCountW'(free_release);
    end
  end

  // Hand the read entry on
  always_comb begin
    transfer_desc = read_desc;
    if (action_copy_q) transfer_desc.egress = port_t'(action_egress_q);
  end

  assign transfer_push = action_q == ACTION_TRANSFER;
  assign ur_push = drain_answer || local_move || released_move;

  always_comb begin
    ur_answer = '{egress: port_t'(SLOT), status: CPL_UR, completer_id: 16'd0, info: local_info};
    if (drain_answer) ur_answer.info = read_desc.cpl_info;
    else if (released_move) ur_answer.info = ingress_queue_ur_desc.cpl_info;
  end

  // Name the entry that was read from its heads before the final select. The
  // read address net reaches every descriptor macro and stays slow until the
  // layout buffers it, so no register is fed from it.
  logic read_accepted_q;
  hdr_index_t read_accept_head_q;
  hdr_index_t read_idle_head_q;
  hdr_index_t read_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_accepted_q <= 1'b0;
      read_accept_head_q <= '0;
      read_idle_head_q <= '0;
    end else if (read_valid) begin
      read_accepted_q <= accept_any;
      read_accept_head_q <= accept_head;
      read_idle_head_q <= idle_head;
    end
  end

  assign read_index = read_accepted_q ? read_accept_head_q : read_idle_head_q;

  always_comb begin
    synth_release = '0;
    if (read_done_q && read_desc.synthesized && read_index >= hdr_index_t'(HdrEntries)
        && (action_q == ACTION_DISCARD || (action_q == ACTION_TRANSFER && !action_copy_q))) begin
      synth_release[SYNTH_W'(read_index-hdr_index_t'(HdrEntries))] = 1'b1;
    end
  end

  // Offer releases from a head register as well
  assign free_head_load = !free_head_valid_q || ingress_queue_free_ready;
  assign free_bypass = free_push && !free_queued_valid && free_head_load;
  assign free_push_ready = free_bypass || free_queue_ready;

  pza_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(FreeDepth)
  ) u_free_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push && !free_bypass),
      .push_ready(free_queue_ready),
      .push_data (read_desc),
      .pop_valid (free_queued_valid),
      .pop_ready (free_head_load),
      .pop_data  (free_queued_desc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_head_valid_q <= 1'b0;
    end else if (free_head_load) begin
      free_head_valid_q <= free_queued_valid || free_push;
    end
  end

  always_ff @(posedge clk) begin
    if (free_head_load && (free_queued_valid || free_push)) begin
      free_head_q <= free_queued_valid ? free_queued_desc : read_desc;
    end
  end

  assign queue_ingress_free_valid = free_head_valid_q;
  assign queue_ingress_free_desc  = free_head_q;

  // Keep unsupported requests until their answer moves on
  pza_fifo #(
      .WIDTH($bits(cpl_info_t)),
      .DEPTH(LocalDepth)
  ) u_local_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(local_push),
      .push_ready(local_push_ready),
      .push_data (ingress_queue_desc.cpl_info),
      .pop_valid (local_valid),
      .pop_ready (local_move),
      .pop_data  (local_info)
  );

  // Offer transfers from a head register behind the FIFO. The reader starts
  // deep logic on the descriptor, so it must leave straight from flops and not
  // through the read pointer mux of the FIFO.
  assign transfer_head_load = !transfer_head_valid_q || ingress_queue_xfer_ready;
  assign transfer_bypass = transfer_push && !transfer_queued_valid && transfer_head_load;
  assign transfer_push_ready = transfer_bypass || transfer_queue_ready;

  pza_fifo #(
      .WIDTH($bits(desc_t)),
      .DEPTH(XferDepth)
  ) u_transfer_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(transfer_push && !transfer_bypass),
      .push_ready(transfer_queue_ready),
      .push_data (transfer_desc),
      .pop_valid (transfer_queued_valid),
      .pop_ready (transfer_head_load),
      .pop_data  (transfer_queued_desc)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      transfer_head_valid_q <= 1'b0;
    end else if (transfer_head_load) begin
      transfer_head_valid_q <= transfer_queued_valid || transfer_push;
    end
  end

  always_ff @(posedge clk) begin
    if (transfer_head_load && (transfer_queued_valid || transfer_push)) begin
      transfer_head_q <= transfer_queued_valid ? transfer_queued_desc : transfer_desc;
    end
  end

  assign queue_ingress_xfer_valid = transfer_head_valid_q;
  assign queue_ingress_xfer_desc  = transfer_head_q;

  pza_fifo #(
      .WIDTH($bits(cpl_gen_t)),
      .DEPTH(UrDepth)
  ) u_ur_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ur_push),
      .push_ready(ur_push_ready),
      .push_data (ur_answer),
      .pop_valid (queue_egress_ur_valid),
      .pop_ready (egress_queue_ur_ready),
      .pop_data  (queue_egress_ur)
  );

endmodule
