// Throughput of all nine ports under uniform random writes and completions

// Every ingress offers 95% of its link rate. A new transaction is a 256-byte write or a 256-byte
// read, with equal chance, to a destination weighted by width: the upstream port spreads over the
// downstream ports, and each downstream port sends half upstream and half to the other downstream
// ports. The traffic matrix is symmetric, so the 256-byte completions that answer the reads load
// every egress like the writes. Completions owed are paced by the answering port's own budget.
class tb_throughput extends pza_test_base;
  int measure_cycles = 40000;
  int warmup_cycles = 5000;
  int round_trip_cycles = 128;
  real offered = 0.95;
  real target = 0.90;
  real offered_floor = 0.90;
  bit stop;
  longint address_index[9];
  int writes_offered[9];
  int reads_offered[9];
  int completions_offered[9];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_throughput", test_env, test_apb);
    void'($value$plusargs("measure_cycles=%d", measure_cycles));
  endfunction

  // Addresses cycle over 64 lines per source, so the partners' memories stay small
  function bit [63:0] next_address(int source, int target_port);
    address_index[source]++;
    if (target_port == 0)
      return 64'h1000_0000 + 64'(source) * 64'h0100_0000 + 64'(256 * (address_index[source] % 64));
    return port_memory_base(
        target_port
    ) + 64'(source) * 64'h0010_0000 + 64'(256 * (address_index[source] % 64));
  endfunction

  function int pick_destination(int p);
    int last = env.model.num_active() - 1;
    int destination;
    if (p == 0) return 1 + $urandom_range(last - 1);
    if ($urandom_range(1)) return 0;
    do destination = 1 + $urandom_range(last - 1); while (destination == p);
    return destination;
  endfunction

  // Offer writes, reads and owed completions from one port at its share of the link rate
  task source(int p);
    real tokens = 0;
    real rate = offered * env.partners[p].width_dw * 12.0 / 13.0;
    pza_agent agent = env.agents[p];
    while (!stop) begin
      env.wait_cycles(1);
      tokens += rate;
      while (env.partners[p].tx_queue.size() < 4) begin
        // Pick an owed completion or a new request at random, so neither starves the other
        if (agent.held_answers.size() > 0 && ($urandom_range(
                1
            ) || agent.outstanding.num() >= 256)) begin
          pza_tlp answer = agent.held_answers[0];
          int cost = answer.size_dw() + 2;
          if (tokens < cost) break;
          env.partners[p].send(agent.held_answers.pop_front());
          completions_offered[p]++;
          tokens -= cost;
        end else begin
          int destination;
          if (tokens < 69.0) break;
          destination = pick_destination(p);
          if ($urandom_range(1) && agent.outstanding.num() < 256) begin
            void'(agent.read(next_address(p, destination), 64));
            reads_offered[p]++;
            tokens -= 5.0;
          end else begin
            void'(agent.write(next_address(p, destination), 64));
            writes_offered[p]++;
            tokens -= 69.0;
          end
        end
      end
      if (tokens > 4 * 69.0) tokens = 4 * 69.0;
    end
  endtask

  // Advertise what a real partner would: credits covering its own round trip at its link rate
  function void set_round_trip_credits();
    for (int p = 0; p < 9; p++) begin
      int width_dw = env.partners[p].width_dw;
      int data = (round_trip_cycles * width_dw + 3) / 4;
      int headers = (round_trip_cycles * width_dw + 31) / 32;
      if (headers > 127) headers = 127;
      if (data > 2047) data = 2047;
      env.partners[p].adv_hdr = '{headers, headers, headers};
      env.partners[p].adv_data = '{data, 8, data};
      env.partners[p].release_delay_min = 4;
      env.partners[p].release_delay_max = 20;
      env.partners[p].pass_blocked = 1;
    end
  endfunction

  // Charge every egress beat slot to a cause until the test stops
  task sample_slots();
    while (!stop) begin
      env.wait_cycles(1);
      env.latency_split.sample_slots(env.partners);
    end
  endtask

  // Each egress's causes must cover its beat slots, and each ingress must have offered its load
  function void report_slots(int last);
    env.latency_split.report_slots($sformatf("[%0d] %s:", env.cycle, name), last);
    for (int p = 0; p <= last; p++) begin
      longint slots = env.latency_split.slots_of(p);
      longint sent = 0;
      longint depth_sum = 0;
      real share;
      for (int k = 0; k < 4; k++) depth_sum += env.latency_split.crossing_depth[p][k];
      if (depth_sum != env.latency_split.slot_causes[p][SLOT_CROSSING])
        env.fail($sformatf(
                 "egress %0d: %0d crossing slots split by open bookings, %0d counted",
                 p,
                 depth_sum,
                 env.latency_split.slot_causes[p][SLOT_CROSSING]
                 ));
      if (slots < env.partners[p].beat_slots - 1 || slots > env.partners[p].beat_slots + 1)
        env.fail($sformatf(
                 "egress %0d: %0d beat slots charged to causes, %0d seen by its partner",
                 p,
                 slots,
                 env.partners[p].beat_slots
                 ));
      for (int c = 0; c < 3; c++) sent += env.partners[p].tx_tlp_dws[c];
      share = env.partners[p].tx_beat_slots == 0 ? 0.0 :
          real'(sent) / real'(env.partners[p].tx_beat_slots * env.partners[p].width_dw);
      progress($sformatf(
               "ingress %0d: partner sent TLP DWs in %0.1f%% of its link (P %0d, NP %0d, CPL %0d DWs)",
               p,
               100.0 * share,
               env.partners[p].tx_tlp_dws[FC_P],
               env.partners[p].tx_tlp_dws[FC_NP],
               env.partners[p].tx_tlp_dws[FC_CPL]
               ));
      env.check_rate("partner_share", $sformatf("ingress %0d", p), share, offered_floor);
    end
  endfunction

  task run();
    bit up;
    int last = env.model.num_active() - 1;
    int delivered_before;

    set_round_trip_credits();
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    for (int p = 0; p <= last; p++)
      progress($sformatf(
               "port %0d partner advertises %0d headers and %0d P and CPL data credits (%0d-cycle round trip)",
               p,
               env.partners[p].adv_hdr[0],
               env.partners[p].adv_data[0],
               round_trip_cycles
               ));
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 256 bytes on every bridge");
    for (int p = 0; p <= last; p++) config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0830);
    env.drain(20000);

    progress($sformatf(
             "offering 95%% of every link, %0d cycles of warm-up and %0d measured",
             warmup_cycles,
             measure_cycles
             ));
    for (int p = 0; p <= last; p++) begin
      env.agents[p].max_payload  = 256;
      env.agents[p].hold_answers = 1;
    end
    for (int p = 0; p <= last; p++) begin
      automatic int port = p;
      fork
        source(port);
      join_none
    end
    fork
      sample_slots();
    join_none
    env.wait_cycles(warmup_cycles);
    for (int p = 0; p <= last; p++) begin
      env.partners[p].measuring = 1;
      env.partners[p].tx_measuring = 1;
    end
    env.latency_split.measuring = 1;
    throughput_split_clear();
    throughput_measuring = 1;
    delivered_before = env.scoreboard.delivered;
    for (int chunk = 0; chunk < 10; chunk++) begin
      env.wait_cycles(measure_cycles / 10);
      progress($sformatf(
               "%0d%% of the measurement done, %0d TLPs delivered",
               10 * (chunk + 1),
               env.scoreboard.delivered
               ));
    end
    for (int p = 0; p <= last; p++) begin
      env.partners[p].measuring = 0;
      env.partners[p].tx_measuring = 0;
    end
    env.latency_split.measuring = 0;
    throughput_measuring = 0;
    stop = 1;

    for (int p = 0; p <= last; p++) begin
      real share = env.partners[p].beat_slots == 0 ? 0.0 :
          real'(env.partners[p].tlp_beats) / real'(env.partners[p].beat_slots);
      progress($sformatf(
               "egress %0d: %0d of %0d beat slots carry TLP data, %0.1f%% (target %0.0f%%); offered %0d writes, %0d reads, %0d completions",
               p,
               env.partners[p].tlp_beats,
               env.partners[p].beat_slots,
               100.0 * share,
               100.0 * target,
               writes_offered[p],
               reads_offered[p],
               completions_offered[p]
               ));
      env.check_rate("egress_share", $sformatf("egress %0d", p), share, target);
      if (completions_offered[p] == 0 || writes_offered[p] == 0)
        env.fail($sformatf("port %0d offered no completions or no writes", p));
    end
    if (env.scoreboard.delivered == delivered_before)
      env.fail("no TLP was delivered in the measured window");
    report_latency_split();
    report_slots(last);
    if (throughput_split_report($sformatf("[%0d] %s:", env.cycle, name), last) != 0)
      env.fail("a reader showed no known activity state in the measured window");

    progress("releasing owed completions and draining");
    for (int p = 0; p <= last; p++) env.agents[p].release_answers();
    env.drain(100000);
  endtask
endclass
