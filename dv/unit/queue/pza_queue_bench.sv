// Ordering queue bench of one slot

module pza_queue_bench
  import pza_pkg::*;
  import pza_queue_pkg::HDR_PER_QUAD;
#(
    parameter int unsigned SLOT = 0,
    parameter lane_mode_e LANE_MODE = LANE_MODE_X4,
    parameter int unsigned RANDOM_CYCLES = 20000
) (
    input  logic clk,
    input  logic rst_n,
    output logic done,
    output int   error_count
);

  localparam int unsigned HdrEntries = HDR_PER_QUAD * slot_quads(SLOT);
  localparam int WatchdogCycles = 20000;
  localparam int HandoverBookings = (SLOT <= 2) ? 4 : 3;
  localparam int HeldBroadcasts = 6;

  typedef enum int {
    PHASE_MAIN_PATH,
    PHASE_THROUGHPUT,
    PHASE_HANDOVER,
    PHASE_RANDOM,
    PHASE_ID_ORDER,
    PHASE_NP_BLOCKED,
    PHASE_POSTED_BLOCKED,
    PHASE_BROADCAST_HELD,
    PHASE_DRAIN,
    PHASE_RELEASED,
    PHASE_RESET,
    PHASE_FINISH
  } phase_e;

  // One entry the model expects to leave
  typedef struct {
    int uid;
    int hdr_index;
    int egress;
    tlp_class_e tlp_class;
    route_kind_e route;
    bit relaxed_order;
    bit id_based_order;
    bit pass_posted;
    int requester;
    bit synthesized;
    intx_op_e intx_op;
    int born;
    int arrival;
    port_mask_t copies_left;
  } entry_t;

  // Accepted request, compared with the next transfer
  typedef struct {
    int egress;
    sched_req_t request;
  } booking_t;

  logic ingress_queue_valid;
  desc_t ingress_queue_desc;
  logic queue_ingress_ready;
  sched_req_t [NUM_PORTS-1:0] queue_sched_req;
  sched_req_t [NUM_PORTS-1:0] queue_sched_req_taken;
  port_mask_t sched_queue_accept;
  logic ingress_queue_xfer_lead;
  logic queue_ingress_xfer_valid;
  desc_t queue_ingress_xfer_desc;
  logic ingress_queue_xfer_ready;
  logic queue_ingress_free_valid;
  desc_t queue_ingress_free_desc;
  logic ingress_queue_free_ready;
  logic queue_egress_ur_valid;
  cpl_gen_t queue_egress_ur;
  logic egress_queue_ur_ready;
  logic ingress_queue_ur_valid;
  desc_t ingress_queue_ur_desc;
  logic queue_ingress_ur_ready;
  port_mask_t hotplug_queue_drain;
  logic hotplug_queue_intx_clear;
  port_mask_t queue_hotplug_empty;
  logic tracker_queue_valid;
  cpl_gen_t tracker_queue_cpl;
  logic queue_tracker_ready;

  pza_queue #(
      .SLOT(SLOT)
  ) u_dut (
      .clk                     (clk),
      .rst_n                   (dut_rst_n),
      .strap_lane_mode         (LANE_MODE),
      .ingress_queue_valid     (ingress_queue_valid),
      .ingress_queue_desc      (ingress_queue_desc),
      .queue_ingress_ready     (queue_ingress_ready),
      .queue_sched_req         (queue_sched_req),
      .queue_sched_req_taken   (queue_sched_req_taken),
      .sched_queue_accept      (sched_queue_accept),
      .ingress_queue_xfer_lead (ingress_queue_xfer_lead),
      .queue_ingress_xfer_valid(queue_ingress_xfer_valid),
      .queue_ingress_xfer_desc (queue_ingress_xfer_desc),
      .ingress_queue_xfer_ready(ingress_queue_xfer_ready),
      .queue_ingress_free_valid(queue_ingress_free_valid),
      .queue_ingress_free_desc (queue_ingress_free_desc),
      .ingress_queue_free_ready(ingress_queue_free_ready),
      .ingress_queue_ur_valid  (ingress_queue_ur_valid),
      .ingress_queue_ur_desc   (ingress_queue_ur_desc),
      .queue_ingress_ur_ready  (queue_ingress_ur_ready),
      .queue_egress_ur_valid   (queue_egress_ur_valid),
      .queue_egress_ur         (queue_egress_ur),
      .egress_queue_ur_ready   (egress_queue_ur_ready),
      .hotplug_queue_drain     (hotplug_queue_drain),
      .hotplug_queue_intx_clear(hotplug_queue_intx_clear),
      .queue_hotplug_empty     (queue_hotplug_empty),
      .tracker_queue_valid     (tracker_queue_valid),
      .tracker_queue_cpl       (tracker_queue_cpl),
      .queue_tracker_ready     (queue_tracker_ready)
  );

  // Model state
  phase_e phase;
  int cycle;
  int next_uid;
  int arrivals;
  int free_index[$];
  entry_t entries[int];
  int posted_order[NUM_PORTS][$];
  int np_order[NUM_PORTS][$];
  int cpl_order[NUM_PORTS][$];
  booking_t bookings[$];
  int expect_ur[$];
  int expect_free[int];
  bit sent_while_down[int];
  port_mask_t active;
  port_mask_t targets;
  port_mask_t drained_seen_empty;
  bit posted_blocked[NUM_PORTS];
  bit np_blocked[NUM_PORTS];
  bit cpl_blocked[NUM_PORTS];
  logic bench_rst_n;
  logic dut_rst_n;
  int transfers;
  int relaxed_passes;
  int id_passes;
  int accepts;
  int accept_percent;
  int ready_percent;
  int lead_percent;
  int frees;
  int answers;
  int synthesized_count;
  int posted_worst_wait;
  int held_egress = -1;
  tlp_class_e held_class;
  int held_run;
  int held_longest_run;
  int first_request_cycle;
  int main_path_sent;
  bit intx_clear_outstanding;

  logic ingress_queue_xfer_lead_q;
  desc_t pending_desc[$];
  int pending_uid[$];
  cpl_gen_t pending_abort[$];
  int pending_abort_uid[$];
  cpl_gen_t handed_abort[$];
  int handed_abort_uid[$];
  int intx_clear_uid;
  desc_t pending_released[$];
  int pending_released_uid[$];
  int ur_ready_percent;
  int released_taken;
  int released_stalls;

  task automatic fail(string message);
    $display("FAIL pza_queue_bench slot %0d cycle %0d: %s", SLOT, cycle, message);
    error_count++;
    if (error_count > 20) $fatal(1, "pza_queue_bench: too many errors");
  endtask

  function automatic int credits_of(int payload_dw);
    return (payload_dw + 3) / 4;
  endfunction

  function automatic int rows_of(int payload_dw);
    return (payload_dw == 0) ? 1 : (payload_dw + 31) / 32;
  endfunction

  function automatic int uid_of(desc_t desc);
    return {desc.cpl_info.byte_count, desc.cpl_info.lower_address};
  endfunction

  function automatic int pick_egress();
    int egress;
    do egress = $urandom_range(NUM_PORTS - 1); while (!targets[egress]);
    return egress;
  endfunction

  function automatic int outstanding();
    return entries.num();
  endfunction

  // Build a descriptor as the ingress would
  function automatic desc_t make_desc(int uid, int egress, tlp_class_e tlp_class,
                                      route_kind_e route, int payload_dw);
    desc_t desc;
    desc = '0;
    if (free_index.size() == 0) $fatal(1, "pza_queue_bench: the bench ran out of header indices");
    desc.hdr_index = hdr_index_t'(free_index.pop_front());
    desc.group_index = group_index_t'(uid);
    desc.route = route;
    desc.egress = port_t'(egress);
    desc.tlp_class = tlp_class;
    desc.payload_dw = 11'(payload_dw);
    desc.rows = 6'(rows_of(payload_dw));
    desc.cut_through = 1'($urandom_range(1));
    desc.cpl_info.requester_id = 16'(16'h0100 + $urandom_range(2));
    desc.cpl_info.tag = 10'($urandom);
    desc.cpl_info.byte_count = 12'(uid >> 7);
    desc.cpl_info.lower_address = 7'(uid);
    if (tlp_class != CLASS_NP && $urandom_range(99) < 20) desc.relaxed_order = 1'b1;
    if ($urandom_range(99) < 20) desc.id_based_order = 1'b1;
    if (tlp_class == CLASS_CPL && $urandom_range(99) < 5) desc.pass_posted = 1'b1;
    if (tlp_class == CLASS_P && egress == UPSTREAM_PORT && $urandom_range(99) < 10) begin
      desc.intx_op  = intx_op_e'(1 + $urandom_range(1));
      desc.intx_pin = 2'($urandom);
    end
    return desc;
  endfunction

  // Record an entry the queue has taken
  function automatic void record(desc_t desc, int uid);
    entry_t entry;
    entry.uid = uid;
    entry.hdr_index = int'(desc.hdr_index);
    entry.egress = int'(desc.egress);
    entry.tlp_class = desc.tlp_class;
    entry.route = desc.route;
    entry.relaxed_order = desc.relaxed_order;
    entry.id_based_order = desc.id_based_order;
    entry.pass_posted = desc.pass_posted;
    entry.requester = int'(desc.cpl_info.requester_id);
    entry.synthesized = desc.synthesized;
    entry.intx_op = desc.intx_op;
    entry.born = cycle;
    entry.arrival = arrivals++;
    entry.copies_left = '0;
    entries[uid] = entry;

    // An entry taken for a drained egress must be dropped, or answered if non-posted
    if (desc.route == ROUTE_PORT && hotplug_queue_drain[entry.egress]) begin
      sent_while_down[uid] = 1'b1;
      expect_free[entry.hdr_index] = uid;
      if (desc.tlp_class == CLASS_NP) expect_ur.push_back(uid);
    end

    if (desc.route == ROUTE_PORT) begin
      case (desc.tlp_class)
        CLASS_P:  posted_order[entry.egress].push_back(uid);
        CLASS_NP: np_order[entry.egress].push_back(uid);
        default:  cpl_order[entry.egress].push_back(uid);
      endcase
    end else if (desc.route == ROUTE_BROADCAST) begin
      entries[uid].copies_left = active & ~port_mask_t'(1);
      for (int egress = 1; egress < NUM_PORTS; egress++) begin
        if (active[egress]) posted_order[egress].push_back(uid);
      end
    end else begin
      // The ingress frees an unsupported request itself, the queue only answers it
      if (desc.tlp_class == CLASS_NP) expect_ur.push_back(uid);
      free_index.push_back(int'(desc.hdr_index));
      entries.delete(uid);
    end
  endfunction

  function automatic bit forget(ref int list[$], input int uid);
    foreach (list[position]) begin
      if (list[position] == uid) begin
        list.delete(position);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void remove_from(ref int order[$], input int uid);
    foreach (order[position]) begin
      if (order[position] == uid) begin
        order.delete(position);
        return;
      end
    end
  endfunction

  // Ordering table: may a request or completion pass an earlier posted TLP
  function automatic bit may_pass(entry_t entry, entry_t earlier, output bit relaxed);
    bit other_requester;
    relaxed = entry.tlp_class == CLASS_CPL && (entry.relaxed_order || entry.pass_posted);
    other_requester = entry.tlp_class == CLASS_NP && entry.id_based_order
        && earlier.route == ROUTE_PORT
        && !earlier.synthesized && earlier.requester != entry.requester;
    return relaxed || other_requester;
  endfunction

  // An NP or CPL head that the ordering table lets past every posted TLP still queued
  function automatic bit head_may_leave(int uid, int egress);
    bit relaxed;
    foreach (posted_order[egress][position]) begin
      entry_t earlier;
      earlier = entries[posted_order[egress][position]];
      if (earlier.arrival < entries[uid].arrival && !may_pass(entries[uid], earlier, relaxed)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Check the ordering rules for an entry leaving toward an egress
  task automatic check_order(int uid, int egress);
    entry_t entry;
    entry = entries[uid];
    if (entry.tlp_class == CLASS_P || entry.route == ROUTE_BROADCAST) begin
      if (posted_order[egress].size() == 0 || posted_order[egress][0] != uid) begin
        fail($sformatf("posted %0d to %0d passed an earlier posted TLP", uid, egress));
      end
      remove_from(posted_order[egress], uid);
      if (cycle - entry.born > posted_worst_wait) posted_worst_wait = cycle - entry.born;
      return;
    end

    // Non-posted and completions: in order within their class, behind earlier posted
    if (entry.tlp_class == CLASS_NP) begin
      if (np_order[egress].size() == 0 || np_order[egress][0] != uid) begin
        fail($sformatf("request %0d left out of order", uid));
      end
      remove_from(np_order[egress], uid);
    end else begin
      if (cpl_order[egress].size() == 0 || cpl_order[egress][0] != uid) begin
        fail($sformatf("completion %0d left out of order", uid));
      end
      remove_from(cpl_order[egress], uid);
    end
    foreach (posted_order[egress][position]) begin
      entry_t earlier;
      earlier = entries[posted_order[egress][position]];
      if (earlier.arrival < entry.arrival) begin
        bit relaxed;
        if (!may_pass(entry, earlier, relaxed)) begin
          fail($sformatf(
               "%s %0d to %0d passed posted %0d (%s, intx %s, built %0d)",
               entry.tlp_class.name(),
               uid,
               egress,
               earlier.uid,
               earlier.route.name(),
               earlier.intx_op.name(),
               earlier.synthesized
               ));
        end else if (relaxed) begin
          relaxed_passes++;
        end else begin
          id_passes++;
        end
      end
    end
  endtask

  // Scheduler model: one accept a cycle. In the cycle after an accept, the
  // accepted egress offers the request that follows it.
  always @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      sched_queue_accept <= '0;
    end else begin
      port_mask_t candidates;
      sched_req_t offered[NUM_PORTS];
      candidates = '0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        offered[egress] = sched_queue_accept[egress] ? queue_sched_req_taken[egress] :
            queue_sched_req[egress];
        if (offered[egress].valid) begin
          if (egress == SLOT) fail("request toward the own port");
          if (!ingress_queue_xfer_lead_q) fail("request while the reader has no lead");
          if (!(posted_blocked[egress] && offered[egress].tlp_class == CLASS_P)
              && !(np_blocked[egress] && offered[egress].tlp_class == CLASS_NP)
              && !(cpl_blocked[egress] && offered[egress].tlp_class == CLASS_CPL)) begin
            candidates[egress] = 1'b1;
          end
        end
      end
      sched_queue_accept <= '0;
      if (candidates != '0 && $urandom_range(99) < accept_percent) begin
        int egress;
        booking_t booking;
        accepts++;
        do egress = $urandom_range(NUM_PORTS - 1); while (!candidates[egress]);
        sched_queue_accept[egress] <= 1'b1;
        booking.egress  = egress;
        booking.request = offered[egress];
        bookings.push_back(booking);
        if (first_request_cycle < 0) first_request_cycle = cycle;
      end
    end
  end

  // Measure how long a blocked head stays shown while posted writes wait behind it
  always @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      held_run <= 0;
    end else if (held_egress >= 0) begin
      // Cycles without any request count too, because the reader's lead drops
      // the request without ending the head's wait
      if (posted_order[held_egress].size() == 0) begin
        held_run <= 0;
      end else if (!queue_sched_req[held_egress].valid) begin
        if (held_run != 0) held_run <= held_run + 1;
      end else if (queue_sched_req[held_egress].tlp_class == held_class) begin
        held_run <= held_run + 1;
        if (held_run + 1 > held_longest_run) held_longest_run = held_run + 1;
      end else begin
        held_run <= 0;
      end
    end
  end

  // Reader model and release checks
  always @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      ingress_queue_xfer_ready <= 1'b0;
      ingress_queue_free_ready <= 1'b0;
      ingress_queue_xfer_lead <= 1'b0;
      ingress_queue_xfer_lead_q <= 1'b0;
      egress_queue_ur_ready <= 1'b0;
    end else begin
      cycle++;
      ingress_queue_xfer_lead_q <= ingress_queue_xfer_lead;

      // Each transfer matches its booking and obeys the ordering rules
      if (queue_ingress_xfer_valid && ingress_queue_xfer_ready) begin
        desc_t desc;
        booking_t booking;
        int uid;
        desc = queue_ingress_xfer_desc;
        transfers++;
        if (bookings.size() == 0) begin
          fail("transfer without a booking");
        end else begin
          booking = bookings.pop_front();
          if (int'(desc.egress) != booking.egress || desc.tlp_class != booking.request.tlp_class
              || desc.rows != booking.request.rows
              || int'(booking.request.data_credits) != credits_of(
                  int'(desc.payload_dw)
              )) begin
            fail($sformatf(
                 "transfer to %0d differs from its booking to %0d", desc.egress, booking.egress));
          end
          if (desc.tlp_class == CLASS_P && booking.request.intx_op != desc.intx_op) begin
            fail("booking carries the wrong INTx operation");
          end
        end
        if (desc.synthesized && desc.intx_op == INTX_CLEAR) begin
          if (!intx_clear_outstanding) fail("INTx clear marker not expected");
          if (desc.egress != port_t'(UPSTREAM_PORT)) fail("INTx clear marker not toward port 0");
          uid = -1;
          foreach (entries[key]) if (entries[key].intx_op == INTX_CLEAR) uid = key;
          intx_clear_outstanding = 0;
        end else begin
          uid = uid_of(desc);
        end
        if (!entries.exists(uid)) begin
          fail($sformatf("transfer of unknown entry %0d", uid));
        end else begin
          if (sent_while_down.exists(uid)) begin
            fail($sformatf("entry %0d taken while egress %0d was down was sent", uid, desc.egress));
          end
          check_order(uid, int'(desc.egress));
          if (desc.synthesized) begin
            synthesized_count++;
            if (desc.intx_op != INTX_CLEAR
                && (desc.tlp_class != CLASS_CPL || desc.synth_status != CPL_CA)) begin
              fail("completer abort built wrongly");
            end
            entries.delete(uid);
          end else if (entries[uid].route == ROUTE_BROADCAST) begin
            if (!entries[uid].copies_left[desc.egress]) fail("broadcast copy sent twice");
            entries[uid].copies_left[desc.egress] = 1'b0;
            if (entries[uid].copies_left == '0) expect_free[entries[uid].hdr_index] = uid;
          end else begin
            if (expect_free.exists(entries[uid].hdr_index)) begin
              expect_free.delete(entries[uid].hdr_index);
            end
            void'(forget(expect_ur, uid));
            free_index.push_back(entries[uid].hdr_index);
            entries.delete(uid);
          end
        end
      end

      // Released storage belongs to a dropped, answered or finished entry
      if (queue_ingress_free_valid && ingress_queue_free_ready) begin
        int index;
        int uid;
        index = int'(queue_ingress_free_desc.hdr_index);
        frees++;
        if (!expect_free.exists(index)) begin
          fail($sformatf("header %0d freed unexpectedly", index));
        end else begin
          uid = expect_free[index];
          expect_free.delete(index);
          if (entries.exists(uid)) begin
            if (entries[uid].route == ROUTE_BROADCAST && entries[uid].copies_left != '0) begin
              fail("broadcast freed before every copy was sent");
            end
            entries.delete(uid);
          end
          free_index.push_back(index);
        end
      end

      // Unsupported requests are answered on the own egress
      if (queue_egress_ur_valid && egress_queue_ur_ready) begin
        int uid;
        answers++;
        uid = {queue_egress_ur.info.byte_count, queue_egress_ur.info.lower_address};
        if (queue_egress_ur.egress != port_t'(SLOT) || queue_egress_ur.status != CPL_UR) begin
          fail("UR answer with the wrong egress or status");
        end
        if (!forget(expect_ur, uid)) fail($sformatf("UR answer for %0d not expected", uid));
      end

      ingress_queue_xfer_ready <= ($urandom_range(99) < ready_percent);
      ingress_queue_xfer_lead <= (phase == PHASE_MAIN_PATH) || ($urandom_range(99) < lead_percent);
      egress_queue_ur_ready <= ($urandom_range(99) < ur_ready_percent);
      ingress_queue_free_ready <= ($urandom_range(99) < 50);
    end
  end

  // A reset of the queue alone clears every expectation and returns every header.
  // Count the entries and bookings that were dropped.
  function automatic int forget_everything();
    int forgotten;
    forgotten = entries.num() + bookings.size();
    entries.delete();
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      posted_order[egress].delete();
      np_order[egress].delete();
      cpl_order[egress].delete();
    end
    bookings.delete();
    expect_ur.delete();
    expect_free.delete();
    pending_desc.delete();
    pending_uid.delete();
    pending_abort.delete();
    pending_abort_uid.delete();
    pending_released.delete();
    pending_released_uid.delete();
    handed_abort.delete();
    handed_abort_uid.delete();
    intx_clear_outstanding = 0;
    free_index.delete();
    for (int index = 0; index < HdrEntries; index++) free_index.push_back(index);
    free_index.shuffle();
    return forgotten;
  endfunction

  assign dut_rst_n = rst_n && bench_rst_n;

  // Offer queued descriptors and tracker answers, recording each when taken
  always @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      ingress_queue_valid <= 1'b0;
      tracker_queue_valid <= 1'b0;
    end else begin
      if (ingress_queue_valid && queue_ingress_ready) begin
        record(pending_desc.pop_front(), pending_uid.pop_front());
      end
      ingress_queue_valid <= pending_desc.size() != 0;
      if (pending_desc.size() != 0) ingress_queue_desc <= pending_desc[0];

      if (tracker_queue_valid && queue_tracker_ready) begin
        handed_abort.push_back(pending_abort.pop_front());
        handed_abort_uid.push_back(pending_abort_uid.pop_front());
      end

      // Switch-built entries join the lists when the queue enqueues them
      if (u_dut.u_enqueue.synth_select && u_dut.u_enqueue.synth_is_intx) begin
        record_intx_clear(intx_clear_uid);
      end else if (u_dut.u_enqueue.synth_select) begin
        record_abort(handed_abort.pop_front(), handed_abort_uid.pop_front());
      end
      tracker_queue_valid <= pending_abort.size() != 0;
      if (pending_abort.size() != 0) tracker_queue_cpl <= pending_abort[0];
    end
  end

  // Offer released requests as the reader does, holding each until taken
  always @(posedge clk or negedge dut_rst_n) begin
    if (!dut_rst_n) begin
      ingress_queue_ur_valid <= 1'b0;
    end else begin
      if (ingress_queue_ur_valid && queue_ingress_ur_ready) begin
        expect_ur.push_back(pending_released_uid.pop_front());
        void'(pending_released.pop_front());
        released_taken++;
      end else if (ingress_queue_ur_valid) begin
        released_stalls++;
      end
      ingress_queue_ur_valid <= pending_released.size() != 0;
      if (pending_released.size() != 0) ingress_queue_ur_desc <= pending_released[0];
    end
  end

  // Released request of the reader, answered with UR and never queued
  task automatic send_released();
    desc_t desc;
    int uid;
    uid  = next_uid++;
    desc = make_desc(uid, pick_egress(), CLASS_NP, ROUTE_PORT, 0);
    free_index.push_back(int'(desc.hdr_index));
    pending_released.push_back(desc);
    pending_released_uid.push_back(uid);
  endtask

  // Entries of a drained egress may leave as drops or UR answers
  function automatic void expect_drain(int egress);
    foreach (entries[uid]) begin
      if (entries[uid].route == ROUTE_PORT && entries[uid].egress == egress) begin
        if (entries[uid].synthesized) begin
          continue;
        end
        expect_free[entries[uid].hdr_index] = uid;
        if (entries[uid].tlp_class == CLASS_NP) expect_ur.push_back(uid);
      end
    end
  endfunction

  // Forget drained entries once they are gone from the queue
  function automatic void settle_drain(int egress);
    int gone[$];
    foreach (entries[uid]) begin
      if (entries[uid].route == ROUTE_PORT && entries[uid].egress == egress
          && entries[uid].synthesized) begin
        gone.push_back(uid);
      end
    end
    foreach (gone[position]) entries.delete(gone[position]);
    posted_order[egress].delete();
    np_order[egress].delete();
    cpl_order[egress].delete();
  endfunction

  // Queue one descriptor for the ingress port, keeping a few in hand
  task automatic send(desc_t desc, int uid);
    pending_desc.push_back(desc);
    pending_uid.push_back(uid);
    @(posedge clk);
    while (pending_desc.size() > 2) @(posedge clk);
  endtask

  task automatic send_random(bit allow_unsupported);
    int egress;
    int roll;
    int uid;
    tlp_class_e tlp_class;
    route_kind_e route;
    int payload_dw;
    desc_t desc;
    if (free_index.size() == 0) return;
    uid = next_uid++;
    egress = pick_egress();
    roll = $urandom_range(99);
    tlp_class = (roll < 50) ? CLASS_P : (roll < 75) ? CLASS_NP : CLASS_CPL;
    route = ROUTE_PORT;
    roll = $urandom_range(99);
    if (allow_unsupported && roll < 4) route = ROUTE_UNSUPPORTED;
    else if (SLOT == UPSTREAM_PORT && roll < 7) begin
      route = ROUTE_BROADCAST;
      tlp_class = CLASS_P;
    end
    payload_dw = (tlp_class == CLASS_NP) ? ($urandom_range(3) == 0) : 1 + $urandom_range(127);
    desc = make_desc(uid, egress, tlp_class, route, payload_dw);
    send(desc, uid);
  endtask

  // Completer abort from the tracker
  function automatic void record_abort(cpl_gen_t cpl, int uid);
    entry_t entry;
    entry.uid = uid;
    entry.hdr_index = -1;
    entry.egress = int'(cpl.egress);
    entry.tlp_class = CLASS_CPL;
    entry.route = ROUTE_PORT;
    entry.relaxed_order = 1'b0;
    entry.id_based_order = 1'b0;
    entry.pass_posted = 1'b0;
    entry.requester = 16'h0200;
    entry.synthesized = 1'b1;
    entry.intx_op = INTX_NONE;
    entry.born = cycle;
    entry.arrival = arrivals++;
    entry.copies_left = '0;
    entries[uid] = entry;
    cpl_order[entry.egress].push_back(uid);
  endfunction

  task automatic send_abort();
    cpl_gen_t cpl;
    int uid;
    uid = next_uid++;
    cpl = '0;
    cpl.egress = port_t'(pick_egress());
    cpl.status = CPL_CA;
    cpl.completer_id = 16'h0200;
    cpl.info.requester_id = 16'h0100;
    cpl.info.byte_count = 12'(uid >> 7);
    cpl.info.lower_address = 7'(uid);
    pending_abort.push_back(cpl);
    pending_abort_uid.push_back(uid);
  endtask

  // INTx clear marker behind this port's posted writes
  function automatic void record_intx_clear(int uid);
    entry_t entry;
    entry.uid = uid;
    entry.hdr_index = -1;
    entry.egress = UPSTREAM_PORT;
    entry.tlp_class = CLASS_P;
    entry.route = ROUTE_PORT;
    entry.relaxed_order = 1'b0;
    entry.id_based_order = 1'b0;
    entry.pass_posted = 1'b0;
    entry.requester = 0;
    entry.synthesized = 1'b1;
    entry.intx_op = INTX_CLEAR;
    entry.born = cycle;
    entry.arrival = arrivals++;
    entry.copies_left = '0;
    entries[uid] = entry;
    posted_order[UPSTREAM_PORT].push_back(uid);
  endfunction

  task automatic send_intx_clear();
    intx_clear_uid = next_uid++;
    intx_clear_outstanding = 1;
    hotplug_queue_intx_clear <= 1'b1;
    @(posedge clk);
    hotplug_queue_intx_clear <= 1'b0;
  endtask

  task automatic wait_empty(string what);
    int waited;
    waited = 0;
    while (outstanding() != 0 || expect_ur.size() != 0 || pending_desc.size() != 0
           || pending_released.size() != 0
           || pending_abort.size() != 0 || handed_abort.size() != 0 || intx_clear_outstanding) begin
      @(posedge clk);
      waited++;
      if (waited == WatchdogCycles) begin
        fail($sformatf(
             "%s: %0d entries and %0d answers never left", what, outstanding(), expect_ur.size()));
        foreach (entries[uid]) begin
          $display("  left: uid %0d egress %0d class %s route %s", uid, entries[uid].egress,
                   entries[uid].tlp_class.name(), entries[uid].route.name());
          break;
        end
        return;
      end
    end
  endtask

  // Run the phases
  initial begin
    done = 1'b0;
    error_count = 0;
    cycle = 0;
    next_uid = 0;
    arrivals = 0;
    transfers = 0;
    relaxed_passes = 0;
    id_passes = 0;
    accepts = 0;
    accept_percent = 70;
    ready_percent = 80;
    lead_percent = 85;
    frees = 0;
    answers = 0;
    ur_ready_percent = 60;
    released_taken = 0;
    released_stalls = 0;
    ingress_queue_ur_desc = '0;
    synthesized_count = 0;
    posted_worst_wait = 0;
    first_request_cycle = -1;
    intx_clear_outstanding = 0;
    ingress_queue_desc = '0;
    hotplug_queue_drain = '0;
    hotplug_queue_intx_clear = 1'b0;
    tracker_queue_cpl = '0;
    active = active_ports(LANE_MODE);
    targets = active & ~(port_mask_t'(1) << SLOT);
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      posted_blocked[egress] = 0;
      np_blocked[egress] = 0;
      cpl_blocked[egress] = 0;
    end
    bench_rst_n = 1'b1;
    for (int index = 0; index < HdrEntries; index++) free_index.push_back(index);
    free_index.shuffle();
    phase = PHASE_MAIN_PATH;
    wait (rst_n);
    repeat (2) @(posedge clk);

    // Main path: memory write and read downstream, completion upstream
    begin
      desc_t desc;
      int uid;
      int start;
      int egress;
      egress = (SLOT == UPSTREAM_PORT) ? 1 : UPSTREAM_PORT;
      start  = cycle;
      if (SLOT == UPSTREAM_PORT) begin
        uid = next_uid++;
        desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 16);
        desc.relaxed_order = 1'b0;
        desc.id_based_order = 1'b0;
        send(desc, uid);
        uid = next_uid++;
        desc = make_desc(uid, egress, CLASS_NP, ROUTE_PORT, 0);
        desc.id_based_order = 1'b0;
        send(desc, uid);
      end else begin
        uid = next_uid++;
        desc = make_desc(uid, egress, CLASS_CPL, ROUTE_PORT, 16);
        desc.relaxed_order = 1'b0;
        desc.id_based_order = 1'b0;
        desc.pass_posted = 1'b0;
        send(desc, uid);
      end
      wait_empty("main path");
      $display("pza_queue_bench slot %0d: main path done in %0d cycles, first request after %0d",
               SLOT, cycle - start, first_request_cycle - start);
      if (first_request_cycle - start > 6) fail("main path request later than 6 cycles");
    end

    // One egress offered two-row writes back to back with nothing holding them
    phase = PHASE_THROUGHPUT;
    begin
      int egress;
      int start_accepts;
      accept_percent = 100;
      ready_percent = 100;
      lead_percent = 100;
      egress = pick_egress();
      repeat (20) begin
        int uid;
        desc_t desc;
        uid  = next_uid++;
        desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 64);
        pending_desc.push_back(desc);
        pending_uid.push_back(uid);
      end
      repeat (40) @(posedge clk);
      start_accepts = accepts;
      for (int step = 0; step < 1000; step++) begin
        int uid;
        desc_t desc;
        if (pending_desc.size() < 8 && free_index.size() > 8) begin
          uid  = next_uid++;
          desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 64);
          pending_desc.push_back(desc);
          pending_uid.push_back(uid);
        end
        @(posedge clk);
      end
      $display("pza_queue_bench slot %0d: %0d bookings of two-row writes in 1000 cycles", SLOT,
               accepts - start_accepts);
      if (accepts - start_accepts < 950)
        fail("one ingress books two-row packets to one egress less than once a cycle");
      accept_percent = 70;
      ready_percent  = 80;
      lead_percent   = 85;
      wait_empty("throughput");
    end

    // A stopped reader leaves the queue holding its share of bookings and no more
    phase = PHASE_HANDOVER;
    begin
      int egress;
      int most;
      int refused;
      accept_percent = 100;
      ready_percent = 0;
      lead_percent = 100;
      egress = pick_egress();
      repeat (8) begin
        int uid;
        desc_t desc;
        uid  = next_uid++;
        desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 32);
        pending_desc.push_back(desc);
        pending_uid.push_back(uid);
      end
      most = 0;
      refused = 0;
      repeat (60) begin
        @(posedge clk);
        if (bookings.size() > most) most = bookings.size();
        if (bookings.size() == HandoverBookings && queue_sched_req[egress].valid == 1'b0) begin
          refused++;
        end
      end
      $display(
          "pza_queue_bench slot %0d: %0d bookings held for a stopped reader, %0d cycles refused",
          SLOT, most, refused);
      if (most != HandoverBookings) begin
        fail($sformatf(
             "queue held %0d bookings for the reader, expected %0d", most, HandoverBookings));
      end
      if (refused < 40) fail("queue kept requesting with its share of bookings held");
      accept_percent = 70;
      ready_percent  = 80;
      lead_percent   = 85;
      wait_empty("handover");
    end

    // Random traffic with every route and class
    phase = PHASE_RANDOM;
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      if ($urandom_range(99) < 60) send_random(1'b1);
      else @(posedge clk);
      if (SLOT != UPSTREAM_PORT && $urandom_range(999) < 5) send_abort();
      if (SLOT != UPSTREAM_PORT && $urandom_range(999) < 2 && !intx_clear_outstanding) begin
        send_intx_clear();
      end
    end
    wait_empty("random traffic");
    $display("pza_queue_bench slot %0d: random done, %0d transfers, %0d frees, %0d UR answers",
             SLOT, transfers, frees, answers);

    // Bursts of writes of one requester, with ID-ordered reads of another and of the same
    phase = PHASE_ID_ORDER;
    begin
      int egress;
      egress = pick_egress();
      for (int burst = 0; burst < 200; burst++) begin
        while (free_index.size() < 16) @(posedge clk);
        for (int write = 0; write < 5; write++) begin
          int uid;
          desc_t desc;
          uid = next_uid++;
          desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 8);
          desc.relaxed_order = 1'b0;
          desc.id_based_order = 1'b0;
          desc.cpl_info.requester_id = 16'h0A00;
          send(desc, uid);
        end
        for (int read = 0; read < 2; read++) begin
          int uid;
          desc_t desc;
          uid = next_uid++;
          desc = make_desc(uid, egress, CLASS_NP, ROUTE_PORT, 0);
          desc.id_based_order = 1'b1;
          desc.cpl_info.requester_id = (read == 0) ? 16'h0B00 : 16'h0A00;
          send(desc, uid);
        end
      end
      wait_empty("ID-based ordering");
    end
    $display("pza_queue_bench slot %0d: %0d passes of posted by relaxed ordering, %0d by ID", SLOT,
             relaxed_passes, id_passes);
    if (relaxed_passes == 0 || id_passes == 0) fail("an ordering exception was never exercised");

    // Request or completion credits withheld on one egress: posted writes must still pass
    phase = PHASE_NP_BLOCKED;
    for (int blocked = 0; blocked < 2; blocked++) begin
      int egress;
      tlp_class_e held;
      held = blocked == 0 ? CLASS_NP : CLASS_CPL;
      egress = pick_egress();
      np_blocked[egress] = held == CLASS_NP;
      cpl_blocked[egress] = held == CLASS_CPL;
      posted_worst_wait = 0;
      held_longest_run = 0;
      held_class = held;
      held_egress = egress;
      for (int step = 0; step < 3000; step++) begin
        int uid;
        desc_t desc;
        if (free_index.size() > 8 && $urandom_range(99) < 30) begin
          uid = next_uid++;
          desc = make_desc(
              uid,
              egress,
              ($urandom_range(
                  2
              ) == 0) ? held : CLASS_P,
              ROUTE_PORT,
              1 + $urandom_range(
                  7)
          );
          if (desc.tlp_class == CLASS_NP) desc.payload_dw = 0;
          desc.relaxed_order = 1'b0;
          desc.pass_posted   = 1'b0;
          send(desc, uid);
        end else begin
          @(posedge clk);
        end
      end
      $display("pza_queue_bench slot %0d: posted to %0d behind blocked %s, worst wait %0d", SLOT,
               egress, held.name(), posted_worst_wait);
      // A blocked head yields after its 32-cycle wait, so the posted queue catches up well
      // within five such waits
      if (posted_worst_wait > 160) fail("posted writes waited behind a blocked class");

      // A head shown 32 cycles without a grant gives way to the waiting posted writes
      $display("pza_queue_bench slot %0d: blocked %s head shown at most %0d cycles in a row", SLOT,
               held.name(), held_longest_run);
      if (held_longest_run > 40) fail("a blocked head did not give way after its wait");
      held_egress = -1;
      np_blocked[egress] = 0;
      cpl_blocked[egress] = 0;
      wait_empty("blocked class");
    end

    // Posted credits withheld on one egress. Relaxed completions and requests
    // with IDO from another requester must leave while the writes are held.
    phase = PHASE_POSTED_BLOCKED;
    begin
      int held_relaxed;
      int held_id;
      held_relaxed = 0;
      held_id = 0;
      for (int round = 0; round < 6; round++) begin
        int egress;
        int relaxed_before;
        int id_before;
        egress = pick_egress();
        while (free_index.size() < 40) @(posedge clk);
        posted_blocked[egress] = 1;

        // Queue writes of one requester, then reads and completions behind them
        for (int write = 0; write < 6; write++) begin
          int uid;
          desc_t desc;
          uid = next_uid++;
          desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 1 + $urandom_range(15));
          desc.cpl_info.requester_id = 16'h0A00;
          send(desc, uid);
        end
        for (int follower = 0; follower < 16; follower++) begin
          int uid;
          desc_t desc;
          tlp_class_e tlp_class;
          tlp_class = (follower == 0 || (follower > 1 && $urandom_range(1))) ? CLASS_NP : CLASS_CPL;
          uid = next_uid++;
          desc = make_desc(uid, egress, tlp_class, ROUTE_PORT,
                           tlp_class == CLASS_NP ? 0 : 1 + $urandom_range(15));
          desc.cpl_info.requester_id = $urandom_range(1) ? 16'h0A00 : 16'h0B00;
          desc.relaxed_order = tlp_class == CLASS_CPL && $urandom_range(1);
          desc.id_based_order = $urandom_range(1);
          desc.pass_posted = desc.relaxed_order ||
              (tlp_class == CLASS_CPL && $urandom_range(3) == 0);

          // Open each round with one head of each class that may pass
          if (follower == 0) begin
            desc.cpl_info.requester_id = 16'h0B00;
            desc.id_based_order = 1'b1;
          end else if (follower == 1) begin
            desc.relaxed_order = 1'b1;
            desc.pass_posted   = 1'b1;
          end
          send(desc, uid);
        end

        // Let every exempt head leave, then check that none is still waiting
        relaxed_before = relaxed_passes;
        id_before = id_passes;
        repeat (600) @(posedge clk);
        if (posted_order[egress].size() != 6) begin
          fail($sformatf("%0d of 6 held writes to %0d left", 6 - posted_order[egress].size(), egress
               ));
        end
        if (np_order[egress].size() != 0 && head_may_leave(np_order[egress][0], egress)) begin
          fail($sformatf(
               "request %0d with IDO waited behind posted writes of another requester",
               np_order[egress][0]
               ));
        end
        if (cpl_order[egress].size() != 0 && head_may_leave(cpl_order[egress][0], egress)) begin
          fail($sformatf(
               "completion %0d with RO waited behind held posted writes", cpl_order[egress][0]));
        end
        held_relaxed += relaxed_passes - relaxed_before;
        held_id += id_passes - id_before;
        $display("pza_queue_bench slot %0d: posted held at %0d, %0d NP and %0d CPL still queued",
                 SLOT, egress, np_order[egress].size(), cpl_order[egress].size());

        posted_blocked[egress] = 0;
        wait_empty("held posted writes");
      end
      $display("pza_queue_bench slot %0d: %0d relaxed and %0d ID-based passes of held writes",
               SLOT, held_relaxed, held_id);
      if (held_relaxed == 0 || held_id == 0) fail("no head passed the held posted writes");
    end

    // Posted credits withheld on one egress behind several broadcasts. The
    // other egresses must take every broadcast and every write that follows.
    phase = PHASE_BROADCAST_HELD;
    if (SLOT == UPSTREAM_PORT) begin
      int held;
      int others_left;
      held = pick_egress();
      while (free_index.size() < 80) @(posedge clk);
      posted_blocked[held] = 1;
      for (int round = 0; round < HeldBroadcasts; round++) begin
        int uid;
        desc_t desc;
        uid  = next_uid++;
        desc = make_desc(uid, held, CLASS_P, ROUTE_BROADCAST, 8);
        send(desc, uid);
        for (int write = 0; write < 8; write++) begin
          int egress;
          do egress = pick_egress(); while (egress == held);
          uid  = next_uid++;
          desc = make_desc(uid, egress, CLASS_P, ROUTE_PORT, 1 + $urandom_range(31));
          send(desc, uid);
        end
      end
      repeat (400) @(posedge clk);
      others_left = 0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (egress != held) others_left += posted_order[egress].size();
      end
      $display(
          "pza_queue_bench slot %0d: %0d broadcasts held at %0d, %0d at %0d, %0d posted left elsewhere",
          SLOT, HeldBroadcasts, held, posted_order[held].size(), held, others_left);
      if (others_left != 0)
        fail("posted TLPs to other egresses waited behind broadcasts held at one");
      if (posted_order[held].size() < HeldBroadcasts) fail("a held egress sent a broadcast");
      posted_blocked[held] = 0;
      wait_empty("held broadcasts");
    end

    // Drain one egress with traffic queued for it
    phase = PHASE_DRAIN;
    begin
      int egress;
      int waited;
      egress = pick_egress();
      np_blocked[egress] = 1;
      for (int step = 0; step < 400; step++) begin
        int uid;
        desc_t desc;
        if (free_index.size() > 8 && $urandom_range(99) < 50) begin
          uid = next_uid++;
          desc = make_desc(uid, egress, tlp_class_e'($urandom_range(2)), ROUTE_PORT,
                           1 + $urandom_range(7));
          if (desc.tlp_class == CLASS_NP) desc.payload_dw = 0;
          send(desc, uid);
        end else begin
          @(posedge clk);
        end
      end
      targets[egress] = 1'b0;
      while (pending_desc.size() != 0) @(posedge clk);
      hotplug_queue_drain[egress] <= 1'b1;
      @(posedge clk);
      @(posedge clk);
      @(posedge clk);
      expect_drain(egress);
      waited = 0;
      while (!queue_hotplug_empty[egress] && waited < WatchdogCycles) begin
        @(posedge clk);
        waited++;
      end
      if (!queue_hotplug_empty[egress]) fail("drained egress never reported empty");

      // Send more toward the drained egress, which must drop or answer each
      for (int late = 0; late < 24; late++) begin
        int uid;
        desc_t desc;
        uid = next_uid++;
        desc = make_desc(uid, egress, tlp_class_e'($urandom_range(2)), ROUTE_PORT,
                         1 + $urandom_range(7));
        if (desc.tlp_class == CLASS_NP) desc.payload_dw = 0;
        send(desc, uid);
      end
      while (pending_desc.size() != 0) @(posedge clk);
      waited = 0;
      while (waited < WatchdogCycles) begin
        int left;
        left = 0;
        foreach (sent_while_down[uid]) if (entries.exists(uid)) left++;
        foreach (expect_ur[position]) if (sent_while_down.exists(expect_ur[position])) left++;
        if (left == 0 && queue_hotplug_empty[egress]) break;
        @(posedge clk);
        waited++;
      end
      if (waited == WatchdogCycles) fail("entries taken while the egress was down stayed queued");
      $display(
          "pza_queue_bench slot %0d: %0d entries taken for down egress %0d dropped or answered",
          SLOT, sent_while_down.num(), egress);
      sent_while_down.delete();
      repeat (8) @(posedge clk);
      settle_drain(egress);
      hotplug_queue_drain[egress] <= 1'b0;
      np_blocked[egress] = 0;
      targets[egress] = 1'b1;
      $display("pza_queue_bench slot %0d: egress %0d drained in %0d cycles", SLOT, egress, waited);
      wait_empty("drain");
    end

    // Released requests against a stopped and then slow answer path, mixed with
    // unsupported requests of the enqueue, so both feed the UR FIFO
    phase = PHASE_RELEASED;
    begin
      int stalled_taken;
      ur_ready_percent = 0;
      for (int step = 0; step < 40; step++) begin
        send_released();
        if ($urandom_range(99) < 50) send_random(1'b1);
        else @(posedge clk);
      end
      repeat (200) @(posedge clk);
      stalled_taken = released_taken;
      if (pending_released.size() == 0) fail("released requests never stalled on a full path");
      if (stalled_taken > 4) begin
        fail($sformatf("%0d released requests taken with no answer leaving", stalled_taken));
      end
      ur_ready_percent = 20;
      for (int step = 0; step < 200; step++) begin
        if ($urandom_range(99) < 30) send_released();
        if ($urandom_range(99) < 40) send_random(1'b1);
        else @(posedge clk);
      end
      wait_empty("released");
      ur_ready_percent = 60;
      $display("pza_queue_bench slot %0d: %0d released requests answered, %0d taken while stalled",
               SLOT, released_taken, stalled_taken);
      $display("pza_queue_bench slot %0d: %0d reader cycles held by back-pressure", SLOT,
               released_stalls);
    end

    // Reset in mid-traffic, then send in the first cycle after reset
    phase = PHASE_RESET;
    begin
      desc_t desc;
      int uid;
      for (int step = 0; step < 500; step++) begin
        if ($urandom_range(99) < 60) send_random(1'b0);
        else @(posedge clk);
      end
      @(negedge clk);
      bench_rst_n = 1'b0;
      if (forget_everything() == 0) fail("nothing was queued or in flight at the reset");
      repeat (3) @(posedge clk);
      @(negedge clk);
      bench_rst_n = 1'b1;
      uid = next_uid++;
      desc = make_desc(uid, pick_egress(), CLASS_P, ROUTE_PORT, 8);
      desc.relaxed_order = 1'b0;
      pending_desc.push_back(desc);
      pending_uid.push_back(uid);
      @(posedge clk);
      @(negedge clk);
      if (!queue_ingress_ready || !ingress_queue_valid) begin
        fail("descriptor not taken in the first cycle after reset");
      end
      wait_empty("after reset");
      $display("pza_queue_bench slot %0d: reset in mid-traffic, first descriptor after it sent",
               SLOT);
    end

    // Every header index is back
    phase = PHASE_FINISH;
    repeat (20) @(posedge clk);
    if (free_index.size() != HdrEntries) begin
      fail($sformatf("%0d header indices lost", HdrEntries - free_index.size()));
    end
    if (transfers == 0 || frees == 0) fail("no traffic moved");
    if (SLOT != UPSTREAM_PORT && synthesized_count == 0) fail("no switch-built entry was sent");
    $display("pza_queue_bench slot %0d: %0d transfers, %0d frees, %0d answers, %0d built", SLOT,
             transfers, frees, answers, synthesized_count);
    done = 1'b1;
  end

endmodule
