// REPLAY_NUM rollover seen from the link partner

class tb_replay_rollover extends pza_test_base;
  localparam bit [11:0] CORRECTABLE_STATUS = 12'h110;
  localparam int REPLAY_NUM_ROLLOVER = 8;
  localparam int REPLAY_TIMER_TIMEOUT = 12;
  localparam int KIND_REPLAY_TIMEOUT = 10;
  localparam int KIND_REPLAY_ROLLOVER = 11;
  localparam int REPLAYS_PER_ROLLOVER = 4;
  localparam int ROLLOVERS = 2;
  localparam int REPLAY_LIMIT = 400000;
  // The pulse may follow the first replayed TLP onto the wire by a few beats of the link layer
  localparam int PULSE_LAG = 16;
  int port   = 1;
  int writes = 20;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_replay_rollover", test_env, test_apb);
    void'($value$plusargs("replay_port=%d", port));
    void'($value$plusargs("replay_writes=%d", writes));
  endfunction

  function bit [11:0] error_counter(int p, int kind);
    return 12'h400 + 12'(8'h80 * p) + 12'h020 + 12'(4 * kind);
  endfunction

  task read_counter(int p, int kind, output bit [31:0] value);
    bit slave_error;
    apb.read(error_counter(p, kind), value, slave_error);
    if (slave_error) env.fail($sformatf("ERROR[%0d] of port %0d read with PSLVERR", kind, p));
  endtask

  task clear_counter(int p, int kind);
    bit slave_error;
    apb.write(error_counter(p, kind), 32'h0, slave_error);
    if (slave_error) env.fail($sformatf("ERROR[%0d] of port %0d written with PSLVERR", kind, p));
  endtask

  // Read the AER Correctable Error Status of the bridge and compare two of its bits
  task check_correctable(bit rollover, bit timeout, string when);
    bit [31:0] value;
    bit [ 2:0] status;
    config_access(0, 1, bridge_target(port), CORRECTABLE_STATUS, 0, value, status);
    progress($sformatf("bridge %0d Correctable Error Status %s reads %08x", port, when, value));
    if (status != 0)
      env.fail($sformatf(
               "the read of Correctable Error Status %s completed with status %0d", when, status));
    else if (value[REPLAY_NUM_ROLLOVER] != rollover || value[REPLAY_TIMER_TIMEOUT] != timeout)
      env.fail($sformatf(
               "Correctable Error Status of bridge %0d %s reads %08x, expected REPLAY_NUM Rollover %0d and Replay Timer Timeout %0d",
               port,
               when,
               value,
               rollover,
               timeout
               ));
  endtask

  task clear_correctable(bit [31:0] bits);
    bit [31:0] ignored;
    bit [ 2:0] status;
    config_access(1, 1, bridge_target(port), CORRECTABLE_STATUS, bits, ignored, status);
    if (status != 0)
      env.fail($sformatf("the write of Correctable Error Status completed with status %0d", status
               ));
  endtask

  // Check each retrain request against the replays the partner saw on the wire. Request i must
  // come as replay 4i starts: after the middle of the gap from replay 4i - 1, and no later than
  // PULSE_LAG cycles after the first TLP of replay 4i.
  function void check_pulses(int replays_before, int requests_before, int replays);
    pza_link_partner partner = env.partners[port];
    int requests = partner.retrain_requests - requests_before;
    int expected = replays / REPLAYS_PER_ROLLOVER;
    progress($sformatf(
             "%0d replays seen on the wire, %0d retrain requests, %0d expected",
             replays,
             requests,
             expected
             ));
    if (requests != expected)
      env.fail($sformatf(
               "phy_retrain_req of port %0d pulsed %0d times over %0d replays of the same TLPs, expected %0d",
               port,
               requests,
               replays,
               expected
               ));
    for (int i = 1; i <= requests; i++) begin
      longint pulse = partner.retrain_cycle[requests_before+i-1];
      int in_row = partner.retrain_replays_in_row[requests_before+i-1];
      int replay = REPLAYS_PER_ROLLOVER * i;
      longint start, previous;
      if (replay > replays) begin
        env.fail($sformatf(
                 "retrain request %0d at cycle %0d came after only %0d replays", i, pulse, in_row));
        continue;
      end
      start = partner.peer_replay_cycle[replays_before+replay-1];
      previous = partner.peer_replay_cycle[replays_before+replay-2];
      progress($sformatf(
               "retrain request %0d at cycle %0d, replay %0d started on the wire at %0d and replay %0d at %0d",
               i,
               pulse,
               replay - 1,
               previous,
               replay,
               start
               ));
      if (2 * pulse <= start + previous || pulse > start + PULSE_LAG)
        env.fail($sformatf(
                 "retrain request %0d at cycle %0d is not at the start of replay %0d (cycle %0d), replay %0d started at %0d",
                 i,
                 pulse,
                 replay,
                 start,
                 replay - 1,
                 previous
                 ));
    end
  endfunction

  task run();
    bit up;
    pza_link_partner partner;
    int replays_before, requests_before, received_before, replays, waited;
    bit [31:0] timeouts, rollovers;

    if (port < 1 || port > 8 || !env.model.active(port)) begin
      env.fail($sformatf("port %0d is not a downstream port of lane mode %0d", port, env.lane_mode
               ));
      return;
    end
    partner = env.partners[port];
    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case($sformatf("error state of port %0d cleared before the replays", port));
    clear_correctable(32'hFFFF_FFFF);
    check_correctable(0, 0, "before the replays");
    clear_counter(port, KIND_REPLAY_TIMEOUT);
    clear_counter(port, KIND_REPLAY_ROLLOVER);
    read_counter(port, KIND_REPLAY_TIMEOUT, timeouts);
    read_counter(port, KIND_REPLAY_ROLLOVER, rollovers);
    if (timeouts != 0 || rollovers != 0)
      env.fail($sformatf("cleared counters read %0d timeouts and %0d rollovers", timeouts, rollovers
               ));

    begin_case($sformatf("%0d writes to port %0d, whose partner withholds every Ack", writes, port
               ));
    replays_before = partner.peer_replays;
    requests_before = partner.retrain_requests;
    received_before = partner.tlps_received;
    partner.hold_acks = 1;
    for (int i = 0; i < writes; i++) begin
      while (env.partners[0].tx_queue.size() > 16) env.wait_cycles(1);
      void'(env.agents[0].write(port_memory_base(port) + 64'(64 * i), 16));
    end

    // Wait for one replay past the second rollover, and report each replay as it is seen
    waited  = 0;
    replays = 0;
    while (replays <= ROLLOVERS * REPLAYS_PER_ROLLOVER && waited < REPLAY_LIMIT) begin
      env.wait_cycles(1);
      waited++;
      if (partner.peer_replays - replays_before != replays) begin
        replays = partner.peer_replays - replays_before;
        progress($sformatf(
                 "replay %0d seen, %0d new TLPs received, %0d retrain requests so far",
                 replays,
                 partner.tlps_received - received_before,
                 partner.retrain_requests - requests_before
                 ));
      end
    end
    partner.hold_acks = 0;
    progress($sformatf("Acks released after %0d cycles", waited));
    if (replays <= ROLLOVERS * REPLAYS_PER_ROLLOVER)
      env.fail($sformatf(
               "the switch replayed %0d times in %0d cycles, expected %0d",
               replays,
               REPLAY_LIMIT,
               ROLLOVERS * REPLAYS_PER_ROLLOVER + 1
               ));
    env.drain(60000);

    // The Acks were released just after a replay started, so no later replay or request is due
    begin_case($sformatf("rollovers of port %0d against the replays on its wire", port));
    replays = partner.peer_replays - replays_before;
    check_pulses(replays_before, requests_before, replays);
    read_counter(port, KIND_REPLAY_TIMEOUT, timeouts);
    read_counter(port, KIND_REPLAY_ROLLOVER, rollovers);
    progress($sformatf(
             "ERROR counters of port %0d: %0d Replay Timer Timeouts, %0d rollovers",
             port,
             timeouts,
             rollovers
             ));
    if (timeouts != replays)
      env.fail($sformatf(
               "ERROR[%0d] of port %0d counts %0d Replay Timer Timeouts, expected %0d",
               KIND_REPLAY_TIMEOUT,
               port,
               timeouts,
               replays
               ));
    if (rollovers != replays / REPLAYS_PER_ROLLOVER)
      env.fail($sformatf(
               "ERROR[%0d] of port %0d counts %0d REPLAY_NUM Rollovers, expected %0d",
               KIND_REPLAY_ROLLOVER,
               port,
               rollovers,
               replays / REPLAYS_PER_ROLLOVER
               ));

    begin_case($sformatf("AER status of bridge %0d after the rollovers", port));
    check_correctable(1, 1, "after the rollovers");
    clear_correctable(32'h1 << REPLAY_NUM_ROLLOVER);
    check_correctable(0, 1, "after writing 1 to REPLAY_NUM Rollover");
    clear_correctable(32'h1 << REPLAY_TIMER_TIMEOUT);
    check_correctable(0, 0, "after writing 1 to Replay Timer Timeout");
    env.drain(20000);
  endtask
endclass
