// Hot-plug and containment unit test

module pza_hotplug_tb;
  import pza_pkg::*;

  localparam int Entries = 256;
  localparam int RelinkCycles = 40;
  localparam int WatchdogCycles = 400000;

  // Tracked request as the model keeps it
  typedef struct {
    logic [15:0] requester_id;
    logic [9:0] tag;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [6:0] lower_address;
    logic [11:0] byte_count;
    int source;
  } request_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int cycle;
  int errors;
  lane_mode_e strap_lane_mode;

  // Unit ports
  dl_state_e [NUM_PORTS-1:0] link_dl_state;
  port_mask_t phy_hotplug_link_up;
  logic phy_hotplug_hot_reset;
  port_mask_t cfg_hotplug_secondary_reset;
  port_mask_t cfg_hotplug_link_disable;
  port_mask_t cfg_hotplug_power_enable;
  error_event_t [NUM_PORTS-1:0] link_error;
  error_event_t [NUM_PORTS-1:0] ingress_error;
  logic [NUM_PORTS-1:0] hp_presence;
  logic [NUM_PORTS-1:0] hp_attention_button;
  logic [NUM_PORTS-1:0] hp_power_fault;
  port_mask_t hotplug_port_down;
  port_mask_t hotplug_ingress_closed;
  port_mask_t hotplug_queue_drain;
  logic hotplug_upstream_discard;
  port_mask_t hotplug_queue_intx_clear;
  logic hotplug_cfg_upstream_reset;
  slot_event_t [NUM_PORTS-1:0] hotplug_cfg_slot_event;
  port_mask_t hotplug_phy_link_disable_req;
  port_mask_t hotplug_phy_hot_reset_req;
  port_mask_t [NUM_PORTS-1:0] queue_hotplug_empty;
  port_mask_t egress_hotplug_stopped;
  port_mask_t ingress_hotplug_held;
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
  logic [NUM_PORTS-1:0][15:0] cfg_egress_completer_id;
  error_event_t [NUM_PORTS-1:0] mgmt_hotplug_contain_mask;
  port_mask_t mgmt_hotplug_contain_trigger;
  port_mask_t mgmt_hotplug_contain_release;
  logic [15:0] mgmt_hotplug_tracker_timeout;
  contain_status_t [NUM_PORTS-1:0] hotplug_mgmt_status;
  port_mask_t hotplug_mgmt_contain_event;
  port_mask_t hotplug_mgmt_tracker_timeout_event;
  error_event_t [NUM_PORTS-1:0] hotplug_error;

  // Environment controls
  port_mask_t force_link_down;
  port_mask_t phy_ignore_requests;
  port_mask_t hold_egress;
  port_mask_t [NUM_PORTS-1:0] hold_queue;
  int ready_percent;
  int relink_wait[NUM_PORTS];

  // Reference state
  request_t outstanding[NUM_PORTS][$];
  int last_alloc_slot[NUM_PORTS];
  int answers[NUM_PORTS];
  int abort_pulses[NUM_PORTS];
  int surprise_pulses[NUM_PORTS];
  int intx_pulses[NUM_PORTS];
  int contain_events[NUM_PORTS];
  int age_events[NUM_PORTS];
  int slot_presence_changes[NUM_PORTS];
  int slot_button_presses[NUM_PORTS];
  int slot_power_faults[NUM_PORTS];
  int slot_dll_changes[NUM_PORTS];
  bit discard_may_free;

  always #5 clk = ~clk;

  pza_hotplug u_dut (.*);

  function automatic void fail(string message);
    $display("FAIL [%0d] %s", cycle, message);
    errors++;
  endfunction

  function automatic void progress(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic port_mask_t active_mask();
    return active_ports(strap_lane_mode);
  endfunction

  // Link partner and PHY: a requested disable or hot reset drops the link at once
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (!active_mask() [port]) begin
        link_dl_state[port] <= DL_INACTIVE;
      end else if (force_link_down[port] || (!phy_ignore_requests[port]
          && (hotplug_phy_link_disable_req[port] || hotplug_phy_hot_reset_req[port]))) begin
        link_dl_state[port] <= DL_INACTIVE;
        relink_wait[port]   <= RelinkCycles;
      end else if (relink_wait[port] > 0) begin
        relink_wait[port]   <= relink_wait[port] - 1;
        link_dl_state[port] <= relink_wait[port] > 4 ? DL_INACTIVE : DL_INIT;
      end else begin
        link_dl_state[port] <= DL_ACTIVE;
      end
    end
  end

  // Egress and ordering queues: stopped follows port-down, answers are taken at random
  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      egress_hotplug_stopped[port] <= hotplug_port_down[port] && !hold_egress[port];
      queue_tracker_ready[port] <= $urandom_range(99) < ready_percent;
      for (int ingress = 0; ingress < NUM_PORTS; ingress++) begin
        queue_hotplug_empty[ingress][port] <= !hold_queue[ingress][port];
      end
    end
  end

  // Check each completer-abort answer against the model
  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (hotplug_error[port].completer_abort) abort_pulses[port]++;
        if (hotplug_error[port].surprise_down) surprise_pulses[port]++;
        if (hotplug_queue_intx_clear[port]) intx_pulses[port]++;
        if (hotplug_mgmt_contain_event[port]) contain_events[port]++;
        if (hotplug_mgmt_tracker_timeout_event[port]) age_events[port]++;
        if (hotplug_cfg_slot_event[port].presence_changed) slot_presence_changes[port]++;
        if (hotplug_cfg_slot_event[port].attention_button_pressed) slot_button_presses[port]++;
        if (hotplug_cfg_slot_event[port].power_fault_detected) slot_power_faults[port]++;
        if (hotplug_cfg_slot_event[port].dll_state_changed) slot_dll_changes[port]++;
        if (tracker_queue_valid[port] && queue_tracker_ready[port]) begin
          check_answer(port, tracker_queue_cpl[port]);
        end
      end
    end
  end

  function automatic void check_answer(int port, cpl_gen_t answer);
    int found = -1;
    answers[port]++;
    if (!hotplug_port_down[port]) fail($sformatf("port %0d answers while up", port));
    foreach (outstanding[port][slot]) begin
      if (found < 0 && outstanding[port][slot].requester_id == answer.info.requester_id
          && outstanding[port][slot].tag == answer.info.tag) begin
        found = slot;
      end
    end
    if (found < 0) begin
      fail($sformatf(
           "port %0d answers %04x tag %0d, which is not outstanding",
           port,
           answer.info.requester_id,
           answer.info.tag
           ));
      return;
    end
    begin
      request_t request = outstanding[port][found];
      if (answer.status != CPL_CA || answer.completer_id != cfg_egress_completer_id[port]
          || int'(answer.egress) != request.source || answer.info.tc != request.tc
          || answer.info.attr != request.attr || answer.info.lower_address != request.lower_address
          || answer.info.byte_count != request.byte_count) begin
        fail($sformatf("port %0d answer %p does not match request %p", port, answer, request));
      end
      if (request.source == UPSTREAM_PORT && hotplug_upstream_discard) begin
        fail($sformatf("port %0d answers a port 0 request during the upstream discard", port));
      end
    end
    outstanding[port].delete(found);
    if (found < last_alloc_slot[port]) last_alloc_slot[port]--;
    else if (found == last_alloc_slot[port]) last_alloc_slot[port] = -1;
  endfunction

  // Stimulus helpers, each driving one cycle
  task automatic next_cycle();
    @(posedge clk);
    #1;
  endtask

  task automatic idle_inputs();
    egress_tracker_alloc_valid = '0;
    egress_tracker_release_valid = '0;
    ingress_tracker_cpl_valid = '0;
    ingress_tracker_cpl_last = '0;
    mgmt_hotplug_contain_trigger = '0;
    mgmt_hotplug_contain_release = '0;
    link_error = '0;
    ingress_error = '0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) next_cycle();
  endtask

  function automatic request_t make_request(int source, logic [15:0] requester_id, logic [9:0] tag);
    request_t request;
    request.requester_id = requester_id;
    request.tag = tag;
    request.tc = 3'($urandom);
    request.attr = 3'($urandom);
    request.lower_address = 7'($urandom);
    request.byte_count = 12'($urandom);
    request.source = source;
    return request;
  endfunction

  // Drive an allocation in the current cycle and record it
  function automatic void drive_alloc(int port, request_t request);
    egress_tracker_alloc_valid[port] = 1'b1;
    egress_tracker_info[port] = '{
        requester_id: request.requester_id,
        tag: request.tag,
        tc: request.tc,
        attr: request.attr,
        lower_address: request.lower_address,
        byte_count: request.byte_count,
        locked: 1'b0
    };
    egress_tracker_source[port] = port_t'(request.source);
    outstanding[port].push_back(request);
    last_alloc_slot[port] = outstanding[port].size() - 1;
  endfunction

  function automatic void drive_release(int port);
    egress_tracker_release_valid[port] = 1'b1;
    egress_tracker_info[port] = '0;
    if (last_alloc_slot[port] >= 0) begin
      outstanding[port].delete(last_alloc_slot[port]);
      last_alloc_slot[port] = -1;
    end
  endfunction

  // Drive a completion. The last one frees the request of its key, and any other one sets what
  // the request still owes.
  function automatic void drive_completion(int port, logic [15:0] requester_id, logic [9:0] tag,
                                           bit last);
    ingress_tracker_cpl_valid[port] = 1'b1;
    ingress_tracker_cpl_requester_id[port] = requester_id;
    ingress_tracker_cpl_tag[port] = tag;
    ingress_tracker_cpl_last[port] = last;
    ingress_tracker_cpl_owed_bytes[port] = 12'($urandom);
    ingress_tracker_cpl_owed_address[port] = 7'($urandom);
    foreach (outstanding[port][slot]) begin
      if (outstanding[port][slot].requester_id == requester_id && outstanding[port][slot].tag == tag)
      begin
        if (!last) begin
          outstanding[port][slot].byte_count = ingress_tracker_cpl_owed_bytes[port];
          outstanding[port][slot].lower_address = ingress_tracker_cpl_owed_address[port];
          return;
        end
        outstanding[port].delete(slot);
        if (slot < last_alloc_slot[port]) last_alloc_slot[port]--;
        else if (slot == last_alloc_slot[port]) last_alloc_slot[port] = -1;
        return;
      end
    end
  endfunction

  task automatic alloc(int port, request_t request);
    drive_alloc(port, request);
    next_cycle();
    idle_inputs();
  endtask

  task automatic complete(int port, logic [15:0] requester_id, logic [9:0] tag, bit last);
    drive_completion(port, requester_id, tag, last);
    next_cycle();
    idle_inputs();
  endtask

  // Compare the free count with the model once the pipelines are empty
  task automatic check_free_counts(string when);
    wait_cycles(12);
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (int'(tracker_egress_free_count[port]) != Entries - outstanding[port].size()) begin
        fail($sformatf(
             "%s: port %0d free count %0d, model %0d",
             when,
             port,
             tracker_egress_free_count[port],
             Entries - outstanding[port].size()
             ));
      end
    end
  endtask

  task automatic wait_until_up(int port, int limit);
    int waited = 0;
    while (hotplug_port_down[port] && waited < limit) begin
      next_cycle();
      waited++;
    end
    if (hotplug_port_down[port])
      fail($sformatf("port %0d still down after %0d cycles", port, limit));
  endtask

  task automatic wait_until_quiet(int port, int limit, output int waited);
    waited = 0;
    while (!hotplug_mgmt_status[port].quiet && waited < limit) begin
      next_cycle();
      waited++;
    end
    if (!hotplug_mgmt_status[port].quiet)
      fail($sformatf("port %0d not quiet after %0d cycles", port, limit));
  endtask

  // Bring every link up after reset
  task automatic bring_up();
    idle_inputs();
    force_link_down = '0;
    phy_ignore_requests = '0;
    hold_egress = '0;
    hold_queue = '0;
    ingress_hotplug_held = '0;
    ready_percent = 70;
    phy_hotplug_hot_reset = 1'b0;
    cfg_hotplug_secondary_reset = '0;
    cfg_hotplug_link_disable = '0;
    cfg_hotplug_power_enable = active_mask() & ~port_mask_t'(1);
    phy_hotplug_link_up = '0;
    hp_presence = active_mask() & ~port_mask_t'(1);
    hp_attention_button = '0;
    hp_power_fault = '0;
    mgmt_hotplug_contain_mask = '0;
    mgmt_hotplug_tracker_timeout = 16'h0000;
    egress_tracker_info = '0;
    egress_tracker_source = '0;
    ingress_tracker_cpl_requester_id = '0;
    ingress_tracker_cpl_tag = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      cfg_egress_completer_id[port] = 16'h0100 | 16'(port << 3);
      last_alloc_slot[port] = -1;
      relink_wait[port] = RelinkCycles;
    end
    #1;
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(2 * RelinkCycles);
    if (hotplug_upstream_discard) fail("upstream discard still high with every link up");
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (hotplug_port_down[port] == active_mask() [port]) begin
        fail($sformatf("port %0d down %b after bring-up", port, hotplug_port_down[port]));
      end
    end
    check_free_counts("after reset");
  endtask

  // Allocate and complete on the main path
  task automatic test_main_path();
    request_t requests[$];
    progress("main path: 16 reads tracked and completed on port 1");
    for (int index = 0; index < 16; index++) begin
      request_t request = make_request(0, 16'h0000, 10'(index));
      requests.push_back(request);
      alloc(1, request);
    end
    check_free_counts("after 16 allocations");
    progress("a completion that is not the last, and one without an entry, free nothing");
    complete(1, 16'h0000, 10'd3, 0);
    complete(1, 16'h0042, 10'd3, 1);
    check_free_counts("after unmatched completions");
    foreach (requests[index]) begin
      complete(1, requests[index].requester_id, requests[index].tag, 1);
      wait_cycles($urandom_range(2));
    end
    check_free_counts("after every completion");
    if (answers[1] != 0) fail("port 1 answered while up");
  endtask

  // Release ends the request bad
  task automatic test_release();
    progress("release frees the entry of the last allocation");
    alloc(2, make_request(1, 16'h0100, 10'd7));
    wait_cycles(3);
    drive_release(2);
    next_cycle();
    idle_inputs();
    check_free_counts("after release");
  endtask

  // Fill a tracker back to back, then empty it in random order
  task automatic test_full();
    request_t requests[$];
    progress("tracker full: 256 allocations on consecutive cycles on port 2");
    for (int index = 0; index < Entries; index++) begin
      request_t request = make_request(1 + index % 2, 16'(16'h0200 + index / 64), 10'(index));
      requests.push_back(request);
      drive_alloc(2, request);
      next_cycle();
      idle_inputs();
    end
    check_free_counts("tracker full");
    if (tracker_egress_free_count[2] != 0) fail("full tracker reports free entries");
    requests.shuffle();
    foreach (requests[index]) begin
      drive_completion(2, requests[index].requester_id, requests[index].tag, 1);
      next_cycle();
      idle_inputs();
    end
    check_free_counts("tracker emptied");
  endtask

  // Random traffic on every active downstream port
  task automatic test_random(int cycles);
    progress($sformatf("random allocations, releases and completions for %0d cycles", cycles));
    for (int step = 0; step < cycles; step++) begin
      for (int port = 1; port < NUM_PORTS; port++) begin
        int choice = $urandom_range(99);
        if (!active_mask() [port]) continue;
        if (choice < 30 && outstanding[port].size() < Entries - 8
            && tracker_egress_free_count[port] > 8) begin
          logic [9:0] tag;
          bit unique_key;
          do begin
            tag = 10'($urandom);
            unique_key = 1;
            foreach (outstanding[port][slot]) begin
              if (outstanding[port][slot].requester_id == 16'h0300 && outstanding[port][slot].tag
                  == tag)
                unique_key = 0;
            end
          end while (!unique_key);
          drive_alloc(port, make_request($urandom_range(1) ? 0 : 2, 16'h0300, tag));
        end else if (choice < 33 && last_alloc_slot[port] >= 0) begin
          drive_release(port);
        end else if (choice < 60 && outstanding[port].size() > 0) begin
          int slot = $urandom_range(outstanding[port].size() - 1);
          request_t request = outstanding[port][slot];
          drive_completion(port, request.requester_id, request.tag, $urandom_range(3) != 0);
        end
      end
      next_cycle();
      idle_inputs();
    end
    check_free_counts("after random traffic");
  endtask

  // Complete every outstanding request of every port
  task automatic drain_model();
    for (int port = 1; port < NUM_PORTS; port++) begin
      while (outstanding[port].size() > 0) begin
        request_t request = outstanding[port][0];
        complete(port, request.requester_id, request.tag, 1);
      end
    end
    check_free_counts("after completing everything");
  endtask

  // Run one down cause on a port with requests outstanding and check the handling
  task automatic test_cause(int port, string cause);
    int before_answers = answers[port];
    int before_intx = intx_pulses[port];
    int before_surprise = surprise_pulses[port];
    int waited;
    progress($sformatf("port-down of port %0d by %s", port, cause));
    for (int index = 0; index < 5; index++) begin
      alloc(port, make_request(index % 2 ? 0 : 3 - port % 2, 16'h0400, 10'(index)));
    end

    // Give two reads a completion that is not their last, so their answers carry what they owe
    complete(port, 16'h0400, 10'd1, 0);
    complete(port, 16'h0400, 10'd2, 0);
    wait_cycles(4);
    case (cause)
      "link down": force_link_down[port] = 1'b1;
      "link disable": cfg_hotplug_link_disable[port] = 1'b1;
      "secondary bus reset": cfg_hotplug_secondary_reset[port] = 1'b1;
      "software containment": mgmt_hotplug_contain_trigger[port] = 1'b1;
      default: fail($sformatf("unknown cause %s", cause));
    endcase
    next_cycle();
    idle_inputs();
    wait_cycles(4);
    if (!hotplug_port_down[port] || !hotplug_queue_drain[port]) begin
      fail($sformatf("%s: port-down or drain of port %0d did not rise", cause, port));
    end
    if (cause == "link disable" && !hotplug_phy_link_disable_req[port])
      fail("no link disable request");
    if (cause == "software containment" && !hotplug_phy_link_disable_req[port]) begin
      fail("containment does not request link disable");
    end
    if (cause == "secondary bus reset" && !hotplug_phy_hot_reset_req[port])
      fail("no hot reset request");
    wait_until_quiet(port, 4000, waited);
    progress($sformatf("port %0d quiet %0d cycles after the cause", port, waited));
    if (answers[port] - before_answers != 5) begin
      fail($sformatf("%s: %0d completer aborts, expected 5", cause, answers[port] - before_answers
           ));
    end
    if (outstanding[port].size() != 0) fail($sformatf("%s: requests left unanswered", cause));
    if (intx_pulses[port] - before_intx != 1)
      fail($sformatf("%s: %0d INTx clear pulses", cause, intx_pulses[port] - before_intx));
    if (surprise_pulses[port] - before_surprise != (cause == "link down")) begin
      fail($sformatf("%s: %0d surprise down reports", cause, surprise_pulses[port] - before_surprise
           ));
    end
    wait_cycles(20);
    if (!hotplug_port_down[port])
      fail($sformatf("%s: port %0d up while the cause holds", cause, port));
    case (cause)
      "link down": force_link_down[port] = 1'b0;
      "link disable": cfg_hotplug_link_disable[port] = 1'b0;
      "secondary bus reset": cfg_hotplug_secondary_reset[port] = 1'b0;
      default: mgmt_hotplug_contain_release[port] = 1'b1;
    endcase
    next_cycle();
    idle_inputs();
    wait_until_up(port, 4 * RelinkCycles);
    check_free_counts({cause, " handled"});
  endtask

  // The sweep waits for the queues and the egress
  task automatic test_drain_handshake(int port, int ingress);
    int start_answers = answers[port];
    progress(
        $sformatf(
        "sweep of port %0d waits for ingress %0d's queue and for the egress to stop", port, ingress
        ));
    for (int index = 0; index < 3; index++)
      alloc(port, make_request(ingress, 16'h0500, 10'(index)));
    hold_queue[ingress][port] = 1'b1;
    hold_egress[port] = 1'b1;
    force_link_down[port] = 1'b1;
    wait_cycles(100);
    if (answers[port] != start_answers) fail("sweep ran before the queues drained");
    hold_queue[ingress][port] = 1'b0;
    wait_cycles(100);
    if (answers[port] != start_answers) fail("sweep ran before the egress stopped");
    hold_egress[port] = 1'b0;
    wait_cycles(400);
    if (answers[port] - start_answers != 3)
      fail($sformatf("%0d answers after the handshake, expected 3", answers[port] - start_answers));
    force_link_down[port] = 1'b0;
    wait_until_up(port, 4 * RelinkCycles);
  endtask

  // A completion accepted as the port goes down frees its entry before the sweep
  task automatic test_free_against_sweep(int port);
    request_t first = make_request(2, 16'h0600, 10'd1);
    request_t second = make_request(2, 16'h0600, 10'd2);
    int start_answers = answers[port];
    progress($sformatf("completion in the cycle the link of port %0d drops, then the sweep", port));
    alloc(port, first);
    alloc(port, second);
    wait_cycles(10);
    force_link_down[port] = 1'b1;
    complete(port, first.requester_id, first.tag, 1);
    wait_cycles(400);
    if (answers[port] - start_answers != 1)
      fail($sformatf("%0d answers, expected 1 for the second request", answers[port] - start_answers
           ));
    force_link_down[port] = 1'b0;
    wait_until_up(port, 4 * RelinkCycles);
    check_free_counts("after free against sweep");
  endtask

  // Containment triggers and their races
  task automatic test_containment_races();
    int events = contain_events[1];
    progress("containment of port 1 by a masked error, then software and release races");
    mgmt_hotplug_contain_mask[1] = '0;
    mgmt_hotplug_contain_mask[1].malformed = 1'b1;
    ingress_error[1].poisoned = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(4);
    if (hotplug_mgmt_status[1].triggered) fail("an unmasked error contained the port");
    ingress_error[1].malformed = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(4);
    if (!hotplug_mgmt_status[1].triggered || hotplug_mgmt_status[1].cause != CONTAIN_CAUSE_ERROR) begin
      fail($sformatf("status %p after a masked error", hotplug_mgmt_status[1]));
    end
    mgmt_hotplug_contain_trigger[1] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(4);
    if (hotplug_mgmt_status[1].cause != CONTAIN_CAUSE_ERROR)
      fail("a trigger in force changed the cause");
    if (contain_events[1] - events != 1) fail("a trigger in force raised an event");
    mgmt_hotplug_contain_release[1] = 1'b1;
    mgmt_hotplug_contain_trigger[1] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(4);
    if (!hotplug_mgmt_status[1].triggered || hotplug_mgmt_status[1].cause != CONTAIN_CAUSE_SOFTWARE)
    begin
      fail($sformatf("status %p after release and trigger together", hotplug_mgmt_status[1]));
    end
    mgmt_hotplug_contain_release[1] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(2);
    if (hotplug_mgmt_status[1].triggered || hotplug_mgmt_status[1].cause != CONTAIN_CAUSE_NONE) begin
      fail("release did not clear the status at once");
    end
    if (!hotplug_port_down[1]) fail("port-down fell with the release before the handling ended");
    wait_until_up(1, 8 * RelinkCycles);
    progress("software trigger and masked error in one cycle take the software cause");
    ingress_error[1].malformed = 1'b1;
    mgmt_hotplug_contain_trigger[1] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(4);
    if (hotplug_mgmt_status[1].cause != CONTAIN_CAUSE_SOFTWARE)
      fail("software did not win the cause");
    mgmt_hotplug_contain_release[1] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_until_up(1, 8 * RelinkCycles);
    progress("surprise down with its mask bit set contains the port");
    mgmt_hotplug_contain_mask[1] = '0;
    mgmt_hotplug_contain_mask[1].surprise_down = 1'b1;
    force_link_down[1] = 1'b1;
    wait_cycles(6);
    force_link_down[1] = 1'b0;
    wait_cycles(6);
    if (!hotplug_mgmt_status[1].triggered
        || hotplug_mgmt_status[1].cause != CONTAIN_CAUSE_SURPRISE_DOWN) begin
      fail($sformatf("status %p after a surprise down", hotplug_mgmt_status[1]));
    end
    mgmt_hotplug_contain_release[1] = 1'b1;
    mgmt_hotplug_contain_mask[1] = '0;
    next_cycle();
    idle_inputs();
    wait_until_up(1, 8 * RelinkCycles);
    if (contain_events[1] - events != 4)
      fail($sformatf("%0d containment events, expected 4", contain_events[1] - events));
  endtask

  // Upstream DL_Down: discard, silent frees of port 0 requests, hot reset downstream
  task automatic test_upstream_discard();
    int start_answers = answers[2];
    progress("upstream DL_Down with requests of port 0 and port 1 tracked on port 2");
    alloc(2, make_request(0, 16'h0700, 10'd1));
    alloc(2, make_request(1, 16'h0700, 10'd2));
    alloc(2, make_request(0, 16'h0700, 10'd3));
    wait_cycles(10);
    force_link_down[0] = 1'b1;
    wait_cycles(4);
    if (!hotplug_upstream_discard || !hotplug_port_down[0] || !hotplug_queue_drain[0]) begin
      fail("upstream discard did not start");
    end
    if (!hotplug_cfg_upstream_reset) fail("the bridges are not reset on upstream DL_Down");
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (active_mask() [port] && !hotplug_phy_hot_reset_req[port]) begin
        fail($sformatf("no hot reset request on port %0d", port));
      end
    end
    wait_cycles(400);
    if (answers[2] - start_answers != 1)
      fail($sformatf("%0d answers on port 2, expected 1", answers[2] - start_answers));
    for (int slot = outstanding[2].size() - 1; slot >= 0; slot--) begin
      if (outstanding[2][slot].source == UPSTREAM_PORT) outstanding[2].delete(slot);
    end
    last_alloc_slot[2] = -1;

    // Keep the upstream ingress holding old headers after the link returns
    ingress_hotplug_held[0] = 1'b1;
    force_link_down[0] = 1'b0;
    wait_cycles(4 * RelinkCycles);
    if (!hotplug_upstream_discard)
      fail("upstream discard ended while port 0's ingress held headers");
    ingress_hotplug_held[0] = 1'b0;
    wait_cycles(4);
    if (hotplug_upstream_discard) fail("upstream discard did not end");
    if (hotplug_cfg_upstream_reset) fail("upstream reset did not end");
    check_free_counts("after the upstream discard");
  endtask

  // Entries age out between TIME and TIME + 1 units plus 256 cycles
  task automatic test_age_out();
    int start;
    int events = age_events[2];
    progress("age-out of one entry on port 2 with TRACKER_TIMEOUT 1");
    mgmt_hotplug_tracker_timeout = 16'd1;
    alloc(2, make_request(1, 16'h0800, 10'd9));
    start = cycle;
    while (age_events[2] == events && cycle - start < 3000) next_cycle();
    if (age_events[2] == events) begin
      fail("the entry did not age out");
    end else if (cycle - start < 1024 || cycle - start > 1024 * 2 + 256 + 4) begin
      fail($sformatf("aged out after %0d cycles", cycle - start));
    end else begin
      progress($sformatf("aged out after %0d cycles", cycle - start));
    end
    outstanding[2].delete();
    last_alloc_slot[2] = -1;
    mgmt_hotplug_tracker_timeout = 16'd0;
    check_free_counts("after age-out");
  endtask

  // Port-down and the request to the PHY outlast their cause until the link has been DL_Inactive
  task automatic test_cause_without_drop(int port, string cause);
    int before_surprise = surprise_pulses[port];
    int waited;
    bit requested;
    progress($sformatf("%s of port %0d set and cleared while the PHY keeps the link up", cause, port
             ));
    phy_ignore_requests[port] = 1'b1;
    alloc(port, make_request(0, 16'h0B00, 10'd1));
    wait_cycles(4);
    case (cause)
      "link disable": cfg_hotplug_link_disable[port] = 1'b1;
      "secondary bus reset": cfg_hotplug_secondary_reset[port] = 1'b1;
      default: mgmt_hotplug_contain_trigger[port] = 1'b1;
    endcase
    next_cycle();
    if (cause == "software containment") idle_inputs();
    wait_until_quiet(port, 1000, waited);

    // Clear the cause before the PHY acts
    case (cause)
      "link disable": cfg_hotplug_link_disable[port] = 1'b0;
      "secondary bus reset": cfg_hotplug_secondary_reset[port] = 1'b0;
      default: mgmt_hotplug_contain_release[port] = 1'b1;
    endcase
    next_cycle();
    idle_inputs();
    wait_cycles(100);
    requested = cause == "secondary bus reset" ? hotplug_phy_hot_reset_req[port] :
        hotplug_phy_link_disable_req[port];
    if (!hotplug_port_down[port]) fail("port-down fell although the link never left DL_Active");
    if (!hotplug_mgmt_status[port].quiet) fail("quiet cleared while port-down lasts");
    if (!requested) fail("the request to the PHY fell with its cause while the link is DL_Active");

    // Let the PHY act on the request that is still held
    phy_ignore_requests[port] = 1'b0;
    wait_until_up(port, 4 * RelinkCycles);
    if (hotplug_phy_link_disable_req[port] || hotplug_phy_hot_reset_req[port])
      fail("the request to the PHY is still up after the port returned");
    if (surprise_pulses[port] != before_surprise)
      fail("the requested link drop was reported as a surprise down");
    check_free_counts({cause, " cleared before the link dropped"});
  endtask

  // Containment whose link stays up: QUIET needs the finished handling and an
  // empty tracker, not the link, and lasts after the release until port-down falls
  task automatic test_containment_link_up(int port);
    int start_answers = answers[port];
    int waited;
    progress($sformatf("software containment of port %0d while the PHY keeps the link up", port));
    phy_ignore_requests[port] = 1'b1;
    hold_egress[port] = 1'b1;
    for (int index = 0; index < 4; index++) begin
      alloc(port, make_request(index % 2 ? 0 : 1, 16'h0C00, 10'(index)));
    end
    mgmt_hotplug_contain_trigger[port] = 1'b1;
    next_cycle();
    idle_inputs();

    // Hold the egress, so the sweep cannot start and the entries stay valid
    for (int index = 0; index < 200; index++) begin
      next_cycle();
      if (hotplug_mgmt_status[port].quiet) begin
        fail("quiet while the egress has not stopped and entries are valid");
        break;
      end
    end
    if (!hotplug_port_down[port] || !hotplug_mgmt_status[port].triggered)
      fail("containment did not take the port down");
    if (!hotplug_phy_link_disable_req[port]) fail("containment does not request link disable");
    if (answers[port] != start_answers) fail("sweep ran before the egress stopped");

    // Let the egress stop; every entry is answered and the port turns quiet with the link up
    hold_egress[port] = 1'b0;
    wait_until_quiet(port, 1000, waited);
    progress($sformatf("port %0d quiet %0d cycles after the egress stopped", port, waited));
    if (answers[port] - start_answers != 4)
      fail($sformatf("%0d completer aborts, expected 4", answers[port] - start_answers));
    if (outstanding[port].size() != 0) fail("quiet with requests left unanswered");
    if (link_dl_state[port] != DL_ACTIVE) fail("the link left DL_Active although the PHY kept it");

    // Release with the link still up; port-down and QUIET last until the link has dropped
    mgmt_hotplug_contain_release[port] = 1'b1;
    next_cycle();
    idle_inputs();
    wait_cycles(20);
    if (hotplug_mgmt_status[port].triggered || hotplug_mgmt_status[port].cause != CONTAIN_CAUSE_NONE)
      fail("TRIGGERED or CAUSE still set after the release");
    if (!hotplug_port_down[port]) fail("port-down fell although the link never left DL_Active");
    if (!hotplug_mgmt_status[port].quiet) fail("quiet cleared while port-down lasts");
    if (!hotplug_phy_link_disable_req[port])
      fail("link disable fell at the release although the link never left DL_Active");
    phy_ignore_requests[port] = 1'b0;
    wait_until_up(port, 4 * RelinkCycles);
    if (hotplug_mgmt_status[port].quiet) fail("quiet still set after port-down fell");
    check_free_counts("after containment with the link up");
  endtask

  // Slot sideband events
  task automatic test_slot_events(int port);
    int presence = slot_presence_changes[port];
    int button = slot_button_presses[port];
    int fault = slot_power_faults[port];
    int dll = slot_dll_changes[port];
    progress($sformatf("slot events of port %0d", port));
    hp_presence[port] = 1'b0;
    wait_cycles(10);
    if (hotplug_cfg_slot_event[port].presence) fail("presence does not follow the input");
    hp_presence[port] = 1'b1;
    hp_attention_button[port] = 1'b1;
    hp_power_fault[port] = 1'b1;
    wait_cycles(10);
    hp_attention_button[port] = 1'b0;
    hp_power_fault[port] = 1'b0;
    force_link_down[port] = 1'b1;
    wait_cycles(10);
    force_link_down[port] = 1'b0;
    wait_until_up(port, 4 * RelinkCycles);
    wait_cycles(4);
    if (slot_presence_changes[port] - presence != 2) fail("presence changes miscounted");
    if (slot_button_presses[port] - button != 1) fail("attention button presses miscounted");
    if (slot_power_faults[port] - fault != 1) fail("power faults miscounted");
    if (slot_dll_changes[port] - dll != 2)
      fail($sformatf("%0d link state changes, expected 2", slot_dll_changes[port] - dll));
  endtask

  // Core reset in the middle of a sweep, then traffic from the first usable cycle
  task automatic test_reset_midway();
    int waited;
    int start_answers = answers[1];
    progress("reset while port 1 sweeps and port 2 holds requests");
    for (int index = 0; index < 10; index++) alloc(1, make_request(2, 16'h0900, 10'(index)));
    for (int index = 0; index < 5; index++) alloc(2, make_request(1, 16'h0900, 10'(index)));
    force_link_down[1] = 1'b1;
    waited = 0;
    while (answers[1] == start_answers && waited < 1000) begin
      next_cycle();
      waited++;
    end
    if (answers[1] == start_answers) fail("port 1 never started its sweep before the reset");
    else if (answers[1] - start_answers >= 10) fail("port 1 finished its sweep before the reset");
    rst_n = 1'b0;
    next_cycle();

    // The reset clears the error counters too, so an error pulse it cuts off is counted nowhere
    for (int port = 1; port < NUM_PORTS; port++) begin
      outstanding[port].delete();
      last_alloc_slot[port] = -1;
      abort_pulses[port] = answers[port];
    end
    repeat (3) begin
      if (tracker_queue_valid != '0 || hotplug_phy_link_disable_req != '0
          || hotplug_phy_hot_reset_req != '0 || hotplug_queue_intx_clear != '0
          || hotplug_error != '0 || tracker_egress_free_count != '0) begin
        fail("outputs active while in reset");
      end
      next_cycle();
    end
    force_link_down[1] = 1'b0;
    rst_n = 1'b1;
    waited = 0;
    while (tracker_egress_free_count[2] == 0 && waited < 20) begin
      next_cycle();
      waited++;
    end
    if (tracker_egress_free_count[2] == 0)
      fail($sformatf("port 2 offers no entry %0d cycles after reset", waited));
    else progress($sformatf("port 2 offers entries %0d cycles after reset", waited));
    alloc(2, make_request(1, 16'h0A00, 10'd1));
    wait_cycles(10);
    complete(2, 16'h0A00, 10'd1, 1);
    wait_until_up(1, 4 * RelinkCycles);
    check_free_counts("after the reset");
  endtask

  // Final checks of the event counts
  task automatic check_totals();
    for (int port = 1; port < NUM_PORTS; port++) begin
      if (abort_pulses[port] != answers[port]) begin
        fail($sformatf(
             "port %0d: %0d completer-abort errors for %0d answers",
             port,
             abort_pulses[port],
             answers[port]
             ));
      end
    end
  endtask

  initial begin
    int mode;
    if (!$value$plusargs("lane_mode=%d", mode)) mode = 2;
    strap_lane_mode = lane_mode_e'(mode);
    cycle = 0;
    errors = 0;
    ready_percent = 70;
    bring_up();
    test_main_path();
    test_release();
    test_full();
    test_cause(1, "link down");
    test_cause(2, "link disable");
    test_cause(1, "secondary bus reset");
    test_cause(2, "software containment");
    test_containment_races();
    test_upstream_discard();
    test_drain_handshake(1, 2);
    test_free_against_sweep(2);
    test_slot_events(2);
    test_cause_without_drop(1, "link disable");
    test_cause_without_drop(1, "secondary bus reset");
    test_cause_without_drop(2, "software containment");
    test_containment_link_up(2);
    if (active_mask() [4]) begin
      test_drain_handshake(3, 0);
      test_free_against_sweep(4);
      test_slot_events(3);
    end
    test_random(3000);
    drain_model();
    test_age_out();
    test_reset_midway();
    check_totals();
    if (errors == 0)
      $display("PASS pza_hotplug_tb: port-down, drain, sweep and tracker as modeled");
    else $display("FAIL pza_hotplug_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $display("FAIL pza_hotplug_tb: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
