// Fabric scheduler unit test

module pza_sched_tb;

  import pza_pkg::*;

  localparam int BookToCredit = 2;
  localparam int QueueDepth = 64;
  localparam int WatchdogCycles = 200000;

  // Test phases
  typedef enum int {
    PHASE_IDLE,
    PHASE_MAIN_PATH,
    PHASE_HOT_SPOT,
    PHASE_CREDIT_HOLD,
    PHASE_RANDOM,
    PHASE_DOWN_AND_CLOSED,
    PHASE_STREAM,
    PHASE_CLEAR_SHORT,
    PHASE_RESET,
    PHASE_DRAIN
  } phase_e;

  typedef struct {
    tlp_class_e tlp_class;
    int rows;
    int data;
    intx_op_e intx_op;
    int id;
  } packet_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req;
  sched_req_t [NUM_PORTS-1:0][NUM_PORTS-1:0] queue_sched_req_taken;
  sched_req_t [NUM_PORTS-1:0] egress_sched_local_req;
  fc_credit_set_t [NUM_PORTS-1:0] egress_sched_credit;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] egress_sched_class_open;
  logic [NUM_PORTS-1:0][4:0] xbar_sched_rows_free;
  port_mask_t hotplug_port_down;
  port_mask_t [NUM_PORTS-1:0] sched_queue_accept;
  port_mask_t sched_egress_local_accept;
  sched_book_t [NUM_PORTS-1:0] sched_book;

  // Model state: queues [requester][egress], requester 9 is the local queue
  packet_t queues[NUM_REQUESTERS][NUM_PORTS][$];
  sched_req_t shown[NUM_REQUESTERS][NUM_PORTS];
  sched_req_t shown_taken[NUM_REQUESTERS][NUM_PORTS];
  sched_req_t shown_prev[NUM_REQUESTERS][NUM_PORTS];
  int shown_id[NUM_REQUESTERS][NUM_PORTS];
  int shown_taken_id[NUM_REQUESTERS][NUM_PORTS];
  int shown_prev_id[NUM_REQUESTERS][NUM_PORTS];
  int back_to_back;
  int stream_bookings;
  int clear_bookings;
  port_mask_t accept_prev[NUM_PORTS];
  int hold_back_cycle[NUM_REQUESTERS];

  // Egress models: available credits and staging rows, debited from the booking
  int credit_hdr[NUM_PORTS][NUM_CLASSES];
  int credit_data[NUM_PORTS][NUM_CLASSES];
  int credit_hdr_published[NUM_PORTS][NUM_CLASSES];
  int credit_data_published[NUM_PORTS][NUM_CLASSES];
  int credit_hdr_owed[NUM_PORTS][NUM_CLASSES];
  int credit_data_owed[NUM_PORTS][NUM_CLASSES];
  bit credit_infinite[NUM_PORTS][NUM_CLASSES];
  int rows_free[NUM_PORTS];
  int rows_published[NUM_PORTS];
  int rows_capacity[NUM_PORTS];
  int rows_in_use[NUM_PORTS][$];
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] class_open_prev[2];
  port_mask_t port_down_prev[2];

  // Measurements
  phase_e phase;
  int cycle;
  int errors;
  int bookings;
  int phase_bookings;
  int next_id;
  int wait_grants[NUM_REQUESTERS];
  int worst_wait;
  int large_wait;
  int large_worst_wait;
  int large_bookings;
  int held_class_passed;
  int return_period;
  int dropped_at_reset;

  pza_sched #(
      .BOOK_TO_CREDIT(BookToCredit),
      .BOOK_TO_ROWS  (BookToCredit)
  ) u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .queue_sched_req          (queue_sched_req),
      .queue_sched_req_taken    (queue_sched_req_taken),
      .egress_sched_local_req   (egress_sched_local_req),
      .egress_sched_credit      (egress_sched_credit),
      .egress_sched_class_open  (egress_sched_class_open),
      .xbar_sched_rows_free     (xbar_sched_rows_free),
      .hotplug_port_down        (hotplug_port_down),
      .sched_queue_accept       (sched_queue_accept),
      .sched_egress_local_accept(sched_egress_local_accept),
      .sched_book               (sched_book)
  );

  always #5 clk = ~clk;

  // Staging rows of each egress, as the package sizes them
  function automatic int staging_rows(int egress);
    return int'(slot_staging_rows(egress));
  endfunction

  task automatic fail(string message);
    $display("FAIL pza_sched_tb cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "pza_sched_tb: too many errors");
  endtask

  function automatic void add_packet(int requester, int egress, tlp_class_e tlp_class, int rows,
                                     int data);
    packet_t packet;
    packet.tlp_class = tlp_class;
    packet.rows = rows;
    packet.data = data;
    packet.intx_op = INTX_NONE;
    if (tlp_class == CLASS_P && egress == UPSTREAM_PORT && phase == PHASE_RANDOM && $urandom_range(
            3
        ) == 0) begin
      packet.intx_op = intx_op_e'(1 + $urandom_range(2));
    end
    packet.id = next_id++;
    queues[requester][egress].push_back(packet);
  endfunction

  function automatic int queued_total();
    int total = 0;
    for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
      for (int egress = 0; egress < NUM_PORTS; egress++) total += queues[requester][egress].size();
    end
    return total;
  endfunction

  // Build the request of one queue entry
  function automatic sched_req_t request_of(int requester, int egress, int position);
    sched_req_t request;
    request = '0;
    if (queues[requester][egress].size() > position && requester != egress
        && cycle >= hold_back_cycle[requester]) begin
      request.valid = 1'b1;
      request.tlp_class = queues[requester][egress][position].tlp_class;
      request.rows = 6'(queues[requester][egress][position].rows);
      request.data_credits = 16'(queues[requester][egress][position].data);
      request.intx_op = queues[requester][egress][position].intx_op;
    end
    return request;
  endfunction

  // Present the head of every queue, and for the ingress queues the entry that
  // follows it. A head accepted in the last cycle is still at the front here,
  // because its booking is popped a cycle after it is registered.
  function automatic void present();
    for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        shown[requester][egress] = request_of(requester, egress, 0);
        shown_id[requester][egress] = shown[requester][egress].valid ?
            queues[requester][egress][0].id : -1;
        shown_taken[requester][egress] = '0;
        shown_taken_id[requester][egress] = -1;
        if (requester == LOCAL_REQUESTER) begin
          egress_sched_local_req[egress] <= shown[requester][egress];
        end else begin
          shown_taken[requester][egress] = request_of(requester, egress, 1);
          if (shown_taken[requester][egress].valid) begin
            shown_taken_id[requester][egress] = queues[requester][egress][1].id;
          end
          queue_sched_req[requester][egress] <= shown[requester][egress];
          queue_sched_req_taken[requester][egress] <= shown_taken[requester][egress];
        end
      end
    end
  endfunction

  // Publish the egress state through one register, as the egress does
  function automatic void publish();
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      fc_credit_set_t credit;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        credit[class_index].hdr_infinite = credit_infinite[egress][class_index];
        credit[class_index].data_infinite = credit_infinite[egress][class_index];
        credit[class_index].hdr = HDR_CREDIT_W'(credit_hdr_published[egress][class_index]);
        credit[class_index].data = DATA_CREDIT_W'(credit_data_published[egress][class_index]);
        credit_hdr_published[egress][class_index] = credit_hdr[egress][class_index];
        credit_data_published[egress][class_index] = credit_data[egress][class_index];
      end
      egress_sched_credit[egress]  <= credit;
      xbar_sched_rows_free[egress] <= 5'(rows_published[egress]);
      rows_published[egress] = rows_free[egress];
    end
  endfunction

  // Check one booking against what was shown and what the egress can take
  task automatic check_booking(int egress, sched_book_t book);
    int requester;
    sched_req_t expected;
    int class_index;
    requester   = int'(book.requester);
    class_index = int'(book.tlp_class);
    if (requester >= NUM_REQUESTERS || requester == egress) begin
      fail($sformatf("egress %0d booked requester %0d", egress, requester));
      return;
    end
    expected = shown_prev[requester][egress];
    if (!expected.valid) begin
      fail($sformatf("egress %0d booked requester %0d with no request", egress, requester));
      return;
    end
    if (book.tlp_class != expected.tlp_class || book.rows != expected.rows
        || book.data_credits != expected.data_credits || book.intx_op != expected.intx_op) begin
      fail($sformatf("egress %0d booking from %0d differs from its request", egress, requester));
    end
    if (requester == LOCAL_REQUESTER ? !sched_egress_local_accept[egress] :
        !sched_queue_accept[requester][egress]) begin
      fail($sformatf("egress %0d booked %0d without its accept", egress, requester));
    end
    if (queues[requester][egress].size() == 0
        || queues[requester][egress][0].id != shown_prev_id[requester][egress]) begin
      fail($sformatf("egress %0d booked a packet of %0d that is gone", egress, requester));
    end else begin
      void'(queues[requester][egress].pop_front());
    end
    if (port_down_prev[0][egress]) fail($sformatf("booking to down port %0d", egress));
    if (!class_open_prev[0][egress][class_index]) begin
      fail($sformatf("booking to closed class %0d of port %0d", class_index, egress));
    end

    // Debit the egress, which must never go below zero
    if (!credit_infinite[egress][class_index]) begin
      // Debit one header credit for every booking, a clear marker included
      credit_hdr[egress][class_index] -= 1;
      credit_data[egress][class_index] -= int'(book.data_credits);
      credit_hdr_owed[egress][class_index] += 1;
      credit_data_owed[egress][class_index] += int'(book.data_credits);
      if (credit_hdr[egress][class_index] < 0 || credit_data[egress][class_index] < 0) begin
        fail($sformatf("egress %0d class %0d booked past its credits", egress, class_index));
      end
    end
    rows_free[egress] -= int'(book.rows);
    rows_in_use[egress].push_back(int'(book.rows));
    if (rows_free[egress] < 0) fail($sformatf("egress %0d booked past its staging rows", egress));

    // Fairness in used grants of this egress
    for (int other = 0; other < NUM_REQUESTERS; other++) begin
      if (other == requester) begin
        if (wait_grants[other] + 1 > worst_wait) worst_wait = wait_grants[other] + 1;
        if (phase == PHASE_HOT_SPOT && egress == 1 && wait_grants[other] + 1 > 9) begin
          fail($sformatf("requester %0d waited %0d grants", other, wait_grants[other] + 1));
        end
        wait_grants[other] = 0;
      end else if (phase == PHASE_HOT_SPOT && egress == 1 && shown_prev[other][1].valid) begin
        wait_grants[other]++;
      end
    end

    if (phase == PHASE_CREDIT_HOLD && egress == 2 && requester == 8) held_class_passed++;
    if (phase == PHASE_STREAM && egress == 0 && requester == 1) stream_bookings++;
    if (phase == PHASE_CLEAR_SHORT && egress == 0 && book.intx_op == INTX_CLEAR) clear_bookings++;
    if (phase == PHASE_CREDIT_HOLD && egress == 2 && requester == 3) begin
      large_bookings++;
      if (large_wait > large_worst_wait) large_worst_wait = large_wait;
      large_wait = 0;
    end
    bookings++;
    phase_bookings++;
  endtask

  // Cycle model
  always @(posedge clk) begin
    if (rst_n) begin
      // Check bookings and accepts
      for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
        if (!$onehot0(sched_queue_accept[ingress]))
          fail($sformatf("ingress %0d took two grants", ingress));
        for (int egress = 0; egress < NUM_PORTS; egress++) begin
          if (sched_queue_accept[ingress][egress]
              && !(sched_book[egress].valid && sched_book[egress].requester == 4'(ingress))) begin
            fail($sformatf("accept %0d to %0d without its booking", ingress, egress));
          end
        end
      end
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        if (sched_book[egress].valid) check_booking(egress, sched_book[egress]);
      end

      // Return credits and rows as the egress transmits
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
          if (phase == PHASE_CLEAR_SHORT && egress == 0) begin
            // Trickle header credits back, so a clear marker often finds a single one
            if (cycle % 4 == 0 && credit_hdr_owed[egress][class_index] > 0) begin
              credit_hdr[egress][class_index] += 1;
              credit_hdr_owed[egress][class_index] -= 1;
            end
            credit_data[egress][class_index] += credit_data_owed[egress][class_index];
            credit_data_owed[egress][class_index] = 0;
          end else if (phase == PHASE_CREDIT_HOLD && egress == 2) begin
            if (cycle % return_period == 0 && credit_data_owed[egress][class_index] > 0) begin
              credit_data[egress][class_index] += 1;
              credit_data_owed[egress][class_index] -= 1;
            end
            if (credit_hdr_owed[egress][class_index] > 0) begin
              credit_hdr[egress][class_index] += 1;
              credit_hdr_owed[egress][class_index] -= 1;
            end
          end else if ($urandom_range(3) == 0) begin
            credit_hdr[egress][class_index] += credit_hdr_owed[egress][class_index];
            credit_data[egress][class_index] += credit_data_owed[egress][class_index];
            credit_hdr_owed[egress][class_index]  = 0;
            credit_data_owed[egress][class_index] = 0;
          end
        end
        while (rows_in_use[egress].size() != 0 && (phase == PHASE_HOT_SPOT
               || phase == PHASE_STREAM || $urandom_range(
            1
        ) == 0)) begin
          rows_free[egress] += rows_in_use[egress].pop_front();
        end
      end
      if (phase == PHASE_CREDIT_HOLD && queues[3][2].size() != 0) large_wait++;

      class_open_prev[1] = class_open_prev[0];
      class_open_prev[0] = egress_sched_class_open;
      port_down_prev[1] = port_down_prev[0];
      port_down_prev[0] = hotplug_port_down;

      // Keep what the trees saw in the cycle that ended, the following request
      // where the ingress was accepted in the cycle before it
      shown_prev = shown;
      shown_prev_id = shown_id;
      for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
        for (int egress = 0; egress < NUM_PORTS; egress++) begin
          if (sched_queue_accept[ingress][egress]) begin
            shown_prev[ingress][egress] = shown_taken[ingress][egress];
            shown_prev_id[ingress][egress] = shown_taken_id[ingress][egress];
          end
        end
        if (sched_queue_accept[ingress] != '0 && accept_prev[ingress] != '0) back_to_back++;
        accept_prev[ingress] = sched_queue_accept[ingress];
      end

      // Pop on accept, as the queues do, and show the next heads
      publish();
      cycle++;
      present();
    end
  end

  // A reset of the scheduler alone ends every booking; the egress returns what they held.
  // Return the packets, rows and credits dropped, so the caller knows traffic was cut.
  function automatic int forget_everything();
    int dropped;
    dropped = 0;
    queue_sched_req = '0;
    queue_sched_req_taken = '0;
    egress_sched_local_req = '0;
    for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
      hold_back_cycle[requester] = 0;
      for (int egress = 0; egress < NUM_PORTS; egress++) begin
        dropped += queues[requester][egress].size();
        queues[requester][egress].delete();
      end
    end
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        dropped += credit_hdr_owed[egress][class_index];
        credit_hdr[egress][class_index] += credit_hdr_owed[egress][class_index];
        credit_data[egress][class_index] += credit_data_owed[egress][class_index];
        credit_hdr_owed[egress][class_index]  = 0;
        credit_data_owed[egress][class_index] = 0;
      end
      while (rows_in_use[egress].size() != 0) begin
        dropped++;
        rows_free[egress] += rows_in_use[egress].pop_front();
      end
    end
    return dropped;
  endfunction

  // Fill queues for a phase
  task automatic run_phase(phase_e next_phase, int cycles);
    phase = next_phase;
    phase_bookings = 0;
    for (int index = 0; index < NUM_REQUESTERS; index++) wait_grants[index] = 0;
    repeat (cycles) begin
      @(negedge clk);
      case (phase)
        PHASE_HOT_SPOT: begin
          for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
            if (requester != 1 && queues[requester][1].size() < 4) begin
              add_packet(requester, 1, tlp_class_e'($urandom_range(2)), 1 + $urandom_range(1), 4);
            end
          end
        end
        PHASE_STREAM: begin
          if (queues[1][0].size() < 6) add_packet(1, 0, CLASS_P, 1, 32);
        end
        PHASE_CLEAR_SHORT: begin
          if (queues[3][0].size() < 2) begin
            add_packet(3, 0, CLASS_P, 1, 0);
            queues[3][0][queues[3][0].size()-1].intx_op = INTX_CLEAR;
          end
          // Pause the writes now and then, so a clear marker also meets a few
          // credits left with nothing else asking for them
          for (int requester = 4; requester < 8; requester++) begin
            if (queues[requester][0].size() < 4 && cycle % 512 < 384) begin
              add_packet(requester, 0, CLASS_P, 1, 1);
            end
          end
        end
        PHASE_CREDIT_HOLD: begin
          if (queues[3][2].size() < 2) add_packet(3, 2, CLASS_P, 4, 32);
          for (int requester = 4; requester < 8; requester++) begin
            if (queues[requester][2].size() < 4) add_packet(requester, 2, CLASS_P, 1, 1);
          end
          if (queues[8][2].size() < 4) add_packet(8, 2, CLASS_CPL, 1, 0);
        end
        PHASE_RANDOM, PHASE_DOWN_AND_CLOSED: begin
          for (int requester = 0; requester < NUM_REQUESTERS; requester++) begin
            int egress;
            egress = $urandom_range(NUM_PORTS - 1);
            if (egress != requester && queues[requester][egress].size() < QueueDepth
                && $urandom_range(
                    99
                ) < 40) begin
              int rows;
              rows = 1 + $urandom_range(3);
              add_packet(requester, egress, tlp_class_e'($urandom_range(2)), rows, $urandom_range(1
                         ) ? 8 * rows : 0);
            end
          end
          if (phase == PHASE_DOWN_AND_CLOSED) begin
            if ($urandom_range(63) == 0) hotplug_port_down[$urandom_range(NUM_PORTS-1)] <= 1'b1;
            if ($urandom_range(31) == 0) hotplug_port_down <= '0;
            if ($urandom_range(31) == 0) begin
              egress_sched_class_open[$urandom_range(NUM_PORTS-1)][$urandom_range(2)] <= 1'b0;
            end
            if ($urandom_range(15) == 0) egress_sched_class_open <= '1;
          end
          for (int requester = 0; requester < NUM_PORTS; requester++) begin
            if ($urandom_range(99) < 3) hold_back_cycle[requester] = cycle + $urandom_range(5);
          end
        end
        default: ;
      endcase
    end

    // Fail a traffic phase that booked nothing
    if (phase != PHASE_IDLE && phase_bookings == 0) begin
      fail($sformatf("phase %s made no booking", phase.name()));
    end
  endtask

  // Reset, run the phases, report
  initial begin
    $display("pza_sched_tb: scheduler with %0d egress trees of %0d requesters", NUM_PORTS,
             NUM_REQUESTERS);
    errors = 0;
    bookings = 0;
    next_id = 0;
    cycle = 0;
    worst_wait = 0;
    large_wait = 0;
    large_worst_wait = 0;
    large_bookings = 0;
    held_class_passed = 0;
    return_period = 1;
    phase = PHASE_IDLE;
    for (int requester = 0; requester < NUM_REQUESTERS; requester++) hold_back_cycle[requester] = 0;
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        credit_hdr[egress][class_index] = 16;
        credit_data[egress][class_index] = 128;
        credit_hdr_published[egress][class_index] = 16;
        credit_data_published[egress][class_index] = 128;
        credit_hdr_owed[egress][class_index] = 0;
        credit_data_owed[egress][class_index] = 0;
        credit_infinite[egress][class_index] = 1'b0;
      end
      rows_capacity[egress] = staging_rows(egress);
      rows_free[egress] = rows_capacity[egress];
      rows_published[egress] = rows_capacity[egress];
    end
    class_open_prev[0] = '1;
    class_open_prev[1] = '1;
    port_down_prev[0] = '0;
    port_down_prev[1] = '0;
    queue_sched_req = '0;
    queue_sched_req_taken = '0;
    egress_sched_local_req = '0;
    egress_sched_class_open = '1;
    hotplug_port_down = '0;
    publish();
    publish();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (4) @(posedge clk);

    // Main path: write, read and completion between x16 ports
    $display("pza_sched_tb: main path");
    phase = PHASE_MAIN_PATH;
    @(negedge clk);
    add_packet(0, 1, CLASS_P, 1, 4);
    add_packet(0, 1, CLASS_NP, 1, 0);
    add_packet(1, 0, CLASS_CPL, 1, 4);
    repeat (20) @(posedge clk);
    if (queued_total() != 0 || bookings != 3) fail("main path packets not booked");

    $display("pza_sched_tb: hot spot on egress 1");
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        credit_infinite[egress][class_index] = 1'b1;
      end
    end
    run_phase(PHASE_HOT_SPOT, 3000);
    $display("pza_sched_tb: hot spot done, %0d bookings, worst wait %0d grants", phase_bookings,
             worst_wait);
    run_phase(PHASE_IDLE, 200);

    $display("pza_sched_tb: large write against small ones on trickling credits");
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      credit_infinite[2][class_index] = 1'b0;
      credit_data[2][class_index] = 40;
    end
    return_period = 2;
    run_phase(PHASE_CREDIT_HOLD, 3000);
    $display("pza_sched_tb: large write booked %0d times, worst wait %0d cycles", large_bookings,
             large_worst_wait);
    $display("pza_sched_tb: completions booked past the held posted class: %0d", held_class_passed);
    if (large_bookings < 20) fail("large write starved by small writes");
    if (held_class_passed < 1000) fail("a held class blocked the other classes");
    run_phase(PHASE_IDLE, 500);

    $display("pza_sched_tb: random traffic with finite credits");
    for (int egress = 0; egress < NUM_PORTS; egress++) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        credit_infinite[egress][class_index] = ($urandom_range(3) == 0);
      end
    end
    run_phase(PHASE_RANDOM, 20000);
    $display("pza_sched_tb: random traffic done, %0d bookings", phase_bookings);

    $display("pza_sched_tb: random traffic with ports down and classes closed");
    run_phase(PHASE_DOWN_AND_CLOSED, 20000);
    hotplug_port_down <= '0;
    egress_sched_class_open <= '1;
    $display("pza_sched_tb: down and closed done, %0d bookings", phase_bookings);

    // One ingress streams one-row writes to one egress and is accepted every cycle
    $display("pza_sched_tb: one ingress streams one-row writes to one egress");
    for (
        int wait_cycles = 0; queued_total() != 0 && wait_cycles < WatchdogCycles; wait_cycles++
    ) begin
      @(posedge clk);
    end
    credit_infinite[0][CLASS_P] = 1'b1;
    begin
      int back_to_back_start;
      back_to_back_start = back_to_back;
      stream_bookings = 0;
      run_phase(PHASE_STREAM, 1000);
      $display("pza_sched_tb: stream done, %0d bookings in 1000 cycles, %0d back to back",
               stream_bookings, back_to_back - back_to_back_start);
      if (stream_bookings < 950) fail("one ingress was booked less than once a cycle");
    end
    run_phase(PHASE_IDLE, 100);

    // Clear markers to the upstream egress against one-credit writes, with header
    // credits returned slowly
    $display("pza_sched_tb: clear markers while posted-header credits are short");
    for (
        int wait_cycles = 0; queued_total() != 0 && wait_cycles < WatchdogCycles; wait_cycles++
    ) begin
      @(posedge clk);
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      credit_infinite[0][class_index] = 1'b0;
    end
    clear_bookings = 0;
    run_phase(PHASE_CLEAR_SHORT, 3000);
    $display("pza_sched_tb: %0d clear markers booked with one header credit each", clear_bookings);
    if (clear_bookings < 5) fail("clear markers starved while header credits were short");
    run_phase(PHASE_IDLE, 200);

    // Reset in mid-traffic, then request in the first cycle after it
    $display("pza_sched_tb: reset in mid-traffic");
    run_phase(PHASE_RANDOM, 500);
    @(negedge clk);
    rst_n = 1'b0;
    phase = PHASE_RESET;
    dropped_at_reset = forget_everything();
    $display("pza_sched_tb: reset dropped %0d packets, rows and credits in flight",
             dropped_at_reset);
    if (dropped_at_reset == 0) fail("nothing was queued or booked when the reset fell");
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    add_packet(2, 1, CLASS_P, 1, 4);
    for (int wait_cycles = 0; queued_total() != 0; wait_cycles++) begin
      if (wait_cycles == 10) begin
        fail("request after reset not booked within 10 cycles");
        break;
      end
      @(posedge clk);
    end

    // Everything queued must be booked once traffic stops
    phase = PHASE_DRAIN;
    for (int wait_cycles = 0; queued_total() != 0; wait_cycles++) begin
      if (wait_cycles == WatchdogCycles) begin
        fail($sformatf("%0d packets never booked", queued_total()));
        break;
      end
      @(posedge clk);
    end
    repeat (10) @(posedge clk);

    if (errors == 0 && bookings > 1000) begin
      $display("PASS pza_sched_tb: %0d bookings, worst hot-spot wait %0d grants", bookings,
               worst_wait);
    end else begin
      $display("FAIL pza_sched_tb: %0d errors, %0d bookings", errors, bookings);
      $fatal(1);
    end
    $finish;
  end

endmodule
