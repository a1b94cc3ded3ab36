// Ordering and request of one egress

module pza_queue_egress
  import pza_pkg::*;
  import pza_queue_pkg::*;
#(
    parameter int unsigned SLOT   = 0,
    parameter int unsigned EGRESS = 1
) (
    input logic clk,
    input logic rst_n,

    // Posted arrivals for this egress, broadcasts included
    input logic posted_enqueue,
    input logic broadcast_enqueue,
    input logic posted_anonymous,
    input logic [15:0] posted_requester,
    output stamp_t posted_enqueue_count_q,

    // Posted departures, a send, a drop or a broadcast skip
    input logic posted_leave,

    // Heads now, and after this cycle with each list kept or its head taken
    input logic posted_nonempty_q,
    input stamp_t posted_head_stamp_q,
    input logic [NUM_CLASSES-1:0] class_nonempty_kept,
    input entry_info_t [NUM_CLASSES-1:0] class_head_info_kept,
    input logic [NUM_CLASSES-1:0] class_nonempty_taken,
    input entry_info_t [NUM_CLASSES-1:0] class_head_info_taken,
    input logic [NUM_CLASSES-1:0] class_nonempty_taken_twice,
    input entry_info_t [NUM_CLASSES-1:0] class_head_info_taken_twice,
    input logic broadcast_waiting_kept,
    input request_info_t broadcast_request_kept,
    input logic broadcast_skip,

    // Request control. The enables are worked out for this egress accepted and
    // not, the second one selected late by any accept of the ingress.
    input logic request_enable_taken,
    input logic request_enable_kept,
    input logic drain,
    input logic accept,

    // Request, the request that follows if it is accepted, and what was shown
    output sched_req_t request_q,
    output sched_req_t request_taken_q,
    output logic shown_valid_q,
    output logic shown_prev_valid_q,
    output source_e shown_prev_source_q,
    output source_pick_t shown_prev_pick_q,
    output logic posted_head_next_q
);

  // Next state is worked out for this egress's accept taken or not, and the
  // accept picks one at the end. The accept arrives late in the cycle from the
  // scheduler's register, so it must not pass the ordering checks. Two more
  // views take the head shown now as well, for the request that follows an
  // accept of it, so that one ingress can be accepted every cycle.
  localparam int unsigned Views = 4;
  localparam int unsigned ViewKept = 0;
  localparam int unsigned ViewTaken = 1;
  localparam int unsigned ViewKeptNext = 2;
  localparam int unsigned ViewTakenNext = 3;

  stamp_t posted_enqueue_q;
  stamp_t posted_leave_q;
  logic posted_outstanding;

  logic record_valid_q;
  logic record_multiple_q;
  logic [15:0] record_requester_q;

  logic current_valid_q;
  tlp_class_e current_class_q;
  tlp_class_e last_class_q;
  logic [WAIT_W-1:0] wait_q;
  logic [BACKOFF_W-1:0] backoff_q;
  tlp_class_e backoff_class_q;
  tlp_class_e accept_class;
  source_e shown_source_q;
  logic taken_valid_q;
  source_e taken_source_q;

  localparam int unsigned StateViews = 2;
  logic [StateViews-1:0][NUM_CLASSES-1:0] class_ready_view;
  logic [Views-1:0] current_valid_view;
  tlp_class_e [Views-1:0] current_class_view;
  source_e [Views-1:0] source_view;
  sched_req_t [Views-1:0] request_view;
  logic [StateViews-1:0][WAIT_W-1:0] wait_view;
  logic [StateViews-1:0][BACKOFF_W-1:0] backoff_view;
  tlp_class_e [StateViews-1:0] backoff_class_view;
  logic [Views-1:0] request_enable_view;

  // Only the checker reads the class readiness of the chosen view
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_CLASSES-1:0] class_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Count posted arrivals and departures
  assign posted_outstanding = posted_enqueue_q != posted_leave_q;
  assign posted_enqueue_count_q = posted_enqueue_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_enqueue_q <= '0;
    end else if (posted_enqueue || broadcast_enqueue) begin
      posted_enqueue_q <= posted_enqueue_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      posted_leave_q <= '0;
    end else if (posted_leave) begin
      posted_leave_q <= posted_leave_q + 1'b1;
    end
  end

  // Track the requester of every queued posted TLP. Broadcasts and switch-built
  // markers count as a second requester, so ID-based ordering never passes them.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_valid_q <= 1'b0;
      record_multiple_q <= 1'b0;
      record_requester_q <= '0;
    end else if (posted_enqueue || broadcast_enqueue) begin
      if (!record_valid_q || !posted_outstanding) begin
        record_valid_q <= 1'b1;
        record_multiple_q <= broadcast_enqueue || posted_anonymous;
        record_requester_q <= posted_requester;
      end else if (broadcast_enqueue || posted_anonymous
                   || posted_requester != record_requester_q) begin
        record_multiple_q <= 1'b1;
      end
    end else if (record_valid_q && !posted_outstanding) begin
      record_valid_q <= 1'b0;
    end
  end

  // Find which posted TLP leaves next, from the registered state
  assign posted_head_next_q = posted_nonempty_q && posted_head_stamp_q == posted_leave_q;

  assign accept_class = (shown_prev_source_q == SOURCE_BROADCAST) ? CLASS_P :
      tlp_class_e'(shown_prev_source_q);

  assign request_enable_view[ViewKept] = request_enable_kept;
  assign request_enable_view[ViewTaken] = request_enable_taken;
  assign request_enable_view[ViewKeptNext] = request_enable_kept;
  assign request_enable_view[ViewTakenNext] = request_enable_taken;

  for (genvar view = 0; view < Views; view++) begin : g_view
    localparam bit Taken = (view == ViewTaken || view == ViewTakenNext);
    localparam bit Next = (view == ViewKeptNext || view == ViewTakenNext);
    logic first_taken;
    source_e first_source;
    logic second_taken;
    source_e second_source;
    logic [NUM_CLASSES-1:0] class_nonempty;
    entry_info_t [NUM_CLASSES-1:0] class_head_info;
    logic broadcast_waiting;
    stamp_t posted_leave_next;
    logic posted_head_next;
    logic posted_ready;
    logic broadcast_ready;
    logic [NUM_CLASSES-1:0] class_ready_here;
    logic [NUM_CLASSES-1:0] others_ready;
    logic [NUM_CLASSES-1:0] class_pickable;
    logic current_ready;
    logic current_others_ready;
    logic request_timeout;
    logic current_keep;
    logic pick_valid;
    tlp_class_e pick_class;
    request_info_t shown_info;

    // Name the heads each view takes: the one the accept refers to, then the
    // one shown now, whose request follows in the next views
    assign first_taken   = Taken;
    assign first_source  = shown_prev_source_q;
    assign second_taken  = Next;
    assign second_source = Taken ? taken_source_q : shown_source_q;

    // Take the heads from their lists. A broadcast copy only marks this
    // egress served, which hides the broadcast head here.
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_head
      logic [1:0] taken_count;
      assign taken_count = 2'(first_taken && first_source == source_e'(class_index))
          + 2'(second_taken && second_source == source_e'(class_index));
      always_comb begin
        case (taken_count)
          2'd0: begin
            class_nonempty[class_index]  = class_nonempty_kept[class_index];
            class_head_info[class_index] = class_head_info_kept[class_index];
          end
          2'd1: begin
            class_nonempty[class_index]  = class_nonempty_taken[class_index];
            class_head_info[class_index] = class_head_info_taken[class_index];
          end
          default: begin
            class_nonempty[class_index]  = class_nonempty_taken_twice[class_index];
            class_head_info[class_index] = class_head_info_taken_twice[class_index];
          end
        endcase
      end
    end

    assign broadcast_waiting = broadcast_waiting_kept
        && !(first_taken && first_source == SOURCE_BROADCAST)
        && !(second_taken && second_source == SOURCE_BROADCAST);
    assign posted_leave_next = posted_leave_q + stamp_t'(broadcast_skip)
        + stamp_t'(first_taken && (first_source == SOURCE_POSTED
                                   || first_source == SOURCE_BROADCAST))
        + stamp_t'(second_taken && (second_source == SOURCE_POSTED
                                    || second_source == SOURCE_BROADCAST));

    // Decide which heads may go after this cycle
    assign posted_head_next = class_nonempty[CLASS_P]
        && class_head_info[CLASS_P].order.stamp == posted_leave_next;
    assign posted_ready = posted_head_next;
    assign broadcast_ready = broadcast_waiting && !posted_head_next;

    for (
        genvar class_index = int'(CLASS_NP); class_index <= int'(CLASS_CPL); class_index++
    ) begin : g_pass
      order_info_t head;
      stamp_t distance;
      logic posted_done;
      logic other_requesters;
      logic relaxed;

      assign head = class_head_info[class_index].order;
      assign distance = posted_leave_q - head.stamp;
      assign posted_done = !distance[STAMP_W-1];
      // Completions carry the requester they return to, not their completer,
      // so only requests pass on ID-based ordering
      assign other_requesters = class_index == int'(CLASS_NP) && head.id_based_order
          && record_valid_q && !record_multiple_q && record_requester_q != head.requester_id;
      assign relaxed = class_index == int'(CLASS_CPL) && (head.relaxed_order || head.pass_posted);
      assign class_ready_here[class_index] = class_nonempty[class_index]
          && (posted_done || other_requesters || relaxed);
    end

    assign class_ready_here[CLASS_P] = posted_ready || broadcast_ready;
    if (!Next) begin : g_ready
      assign class_ready_view[view] = class_ready_here;
    end

    // Look up the shown class, nothing for an unknown class
    always_comb begin
      current_ready = 1'b0;
      current_others_ready = 1'b0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (current_class_q == tlp_class_e'(class_index)) begin
          current_ready = class_ready_here[class_index];
          current_others_ready = others_ready[class_index];
        end
      end
    end

    // Keep the shown class until it is taken, but let the other ready heads
    // past any head that waits too long for its grant. Posted writes then never
    // depend on request or completion credits, and a relaxed completion or
    // ID-ordered request still leaves while posted credits are held. The class
    // that timed out is passed over for the backoff time.
    for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_pick
      assign others_ready[class_index] =
          (class_ready_here & ~(NUM_CLASSES'(1) << class_index)) != '0;
      assign class_pickable[class_index] = class_ready_here[class_index]
          && !(request_timeout && current_class_q == tlp_class_e'(class_index))
          && !(backoff_q != '0 && backoff_class_q == tlp_class_e'(class_index)
               && others_ready[class_index]);
    end

    // The following request starts a fresh pick after the accept of the shown head
    assign request_timeout = !Next && current_valid_q && wait_q == WAIT_W'(WAIT_LIMIT)
        && current_others_ready;
    assign current_keep = !Taken && !Next && current_valid_q && current_ready && !request_timeout;

    always_comb begin
      tlp_class_e base;
      logic [2:0] candidate;
      if (Next) begin
        base = (second_source == SOURCE_BROADCAST) ? CLASS_P : tlp_class_e'(second_source);
      end else begin
        base = Taken ? accept_class : last_class_q;
      end
      pick_valid = 1'b0;
      pick_class = CLASS_P;
      for (int step = NUM_CLASSES; step >= 1; step--) begin
        candidate = {1'b0, base} + 3'(step);
        if (candidate >= 3'(NUM_CLASSES)) candidate = candidate - 3'(NUM_CLASSES);
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (candidate == 3'(class_index) && class_pickable[class_index]) begin
            pick_valid = 1'b1;
            pick_class = tlp_class_e'(class_index);
          end
        end
      end
    end

    assign current_valid_view[view] = current_keep || pick_valid;
    assign current_class_view[view] = current_keep ? current_class_q : pick_class;
    assign source_view[view] = (current_class_view[view] == CLASS_P) ?
        (posted_ready ? SOURCE_POSTED : SOURCE_BROADCAST) : source_e'(current_class_view[view]);

    // Count the wait of the shown head and the backoff of a class that timed out
    if (!Next) begin : g_wait
      always_comb begin
        if (!current_keep) begin
          wait_view[view] = '0;
        end else if (wait_q != WAIT_W'(WAIT_LIMIT)) begin
          wait_view[view] = wait_q + 1'b1;
        end else begin
          wait_view[view] = wait_q;
        end
        backoff_class_view[view] = backoff_class_q;
        if (request_timeout) begin
          backoff_view[view] = BACKOFF_W'(BACKOFF);
          backoff_class_view[view] = current_class_q;
        end else if (Taken && accept_class == backoff_class_q) begin
          backoff_view[view] = '0;
        end else if (backoff_q != '0) begin
          backoff_view[view] = backoff_q - 1'b1;
        end else begin
          backoff_view[view] = backoff_q;
        end
      end
    end

    // Build the request from the chosen head
    always_comb begin
      case (source_view[view])
        SOURCE_NON_POSTED: shown_info = class_head_info[CLASS_NP].request;
        SOURCE_COMPLETION: shown_info = class_head_info[CLASS_CPL].request;
        SOURCE_BROADCAST: shown_info = broadcast_request_kept;
        default: shown_info = class_head_info[CLASS_P].request;
      endcase
    end

    always_comb begin
      request_view[view].valid = current_valid_view[view] && request_enable_view[view]
          && !drain && EGRESS != SLOT;
      request_view[view].tlp_class = current_class_view[view];
      request_view[view].rows = shown_info.rows;
      request_view[view].data_credits = DATA_CREDIT_W'(shown_info.data_credits);
      request_view[view].intx_op = (current_class_view[view] == CLASS_P) ?
          shown_info.intx_op : INTX_NONE;
      request_view[view].intx_pin = shown_info.intx_pin;
    end
  end

  assign class_ready = class_ready_view[ViewKept+int'(accept)];

  // Register the view the accept chose
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current_valid_q <= 1'b0;
      current_class_q <= CLASS_P;
      last_class_q <= CLASS_CPL;
      wait_q <= '0;
      backoff_q <= '0;
      backoff_class_q <= CLASS_NP;
    end else begin
      current_valid_q <= current_valid_view[ViewKept+int'(accept)];
      current_class_q <= current_class_view[ViewKept+int'(accept)];
      if (accept) last_class_q <= accept_class;
      wait_q <= wait_view[ViewKept+int'(accept)];
      backoff_q <= backoff_view[ViewKept+int'(accept)];
      backoff_class_q <= backoff_class_view[ViewKept+int'(accept)];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
      request_taken_q <= '0;
      shown_valid_q <= 1'b0;
      shown_source_q <= SOURCE_POSTED;
      taken_valid_q <= 1'b0;
      taken_source_q <= SOURCE_POSTED;
      shown_prev_valid_q <= 1'b0;
      shown_prev_source_q <= SOURCE_POSTED;
    end else begin
      request_q <= request_view[ViewKept+int'(accept)];
      shown_valid_q <= request_view[ViewKept+int'(accept)].valid;
      shown_source_q <= source_view[ViewKept+int'(accept)];
      request_taken_q <= request_view[ViewKeptNext+int'(accept)];
      taken_valid_q <= request_view[ViewKeptNext+int'(accept)].valid;
      taken_source_q <= source_view[ViewKeptNext+int'(accept)];
      // The scheduler uses the following request after an accept
      shown_prev_valid_q <= accept ? taken_valid_q : shown_valid_q;
      shown_prev_source_q <= accept ? taken_source_q : shown_source_q;
    end
  end

  // Keep the shown source one-hot as well, for the head select of the
  // descriptor read. The encoded source fans out to every view, and its buffer
  // chain alone took about 480 ps ahead of the read address.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shown_prev_pick_q <= source_pick_t'(1) << SOURCE_POSTED;
    end else begin
      shown_prev_pick_q <= source_pick_t'(1) << (accept ? taken_source_q : shown_source_q);
    end
  end

endmodule
