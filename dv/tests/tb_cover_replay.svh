// Replay cases with short and long Ack delays

class tb_cover_replay extends pza_test_base;
  localparam int WRITES_PER_REPLAY = 20;
  localparam int STARVING_READS = 160;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_cover_replay", test_env, test_apb);
  endfunction

  // Send writes from one partner to the other downstream port or the root
  task send_writes(int source, int target, int count, int dws);
    for (int i = 0; i < count; i++) begin
      bit [63:0] address;
      while (env.partners[source].tx_queue.size() > 16) env.wait_cycles(1);
      address = target == 0 ? 64'h1000_0000 + 64'(16 * i) :
          port_memory_base(target) + 64'(16 * i) % 64'h00F0_0000;
      void'(env.agents[source].write(address, dws));
    end
  endtask

  // Send 1-DW reads, or 1-DW writes, from the root to port 2 until its next sequence number has
  // reached the target. An x16 beat can carry several TLPs, so it may pass the target by a few.
  task advance_root_sequence(bit [11:0] target, bit use_writes = 0);
    pza_link_partner root = env.partners[0];
    bit [11:0] start = root.next_tx_seq;
    int needed = int'(12'(target - start));
    int sent_before = root.tlps_sent;
    int queued = 0;
    int waited = 0;
    int advanced;
    while (root.tlps_sent - sent_before < needed && waited < 200000) begin
      if (queued < needed && queued - (root.tlps_sent - sent_before) < 8) begin
        bit [63:0] address = port_memory_base(2) + 64'(64 * (queued % 4096));
        if (use_writes) void'(env.agents[0].write(address, 1));
        else void'(env.agents[0].read(address, 1));
        queued++;
      end
      env.wait_cycles(1);
      waited++;
    end
    advanced = int'(12'(root.next_tx_seq - start));
    if (advanced < needed || advanced > needed + 8)
      env.fail($sformatf(
               "the root's sequence number reached %03x, not %03x", root.next_tx_seq, target));
  endtask

  // Queue reads without waiting, so that they can stay behind missing credits
  function void queue_reads(int source, int target, int count);
    for (int i = 0; i < count; i++)
    void'(env.agents[source].read(port_memory_base(target) + 64'(64 * i), 1));
  endfunction

  task replay_cases(int unsigned low, int unsigned high);
    pza_link_partner root = env.partners[0];
    pza_link_partner endpoint = env.partners[1];
    int naks_before[2];
    int replays_before[2];
    int duplicates_before;
    int retrains_before;
    int waited;
    string delay = $sformatf("Ack delay %0d to %0d cycles", low, high);

    set_ack_delay(low, high);

    begin_case({"corrupted LCRCs with TLPs behind them, ", delay});
    naks_before = '{root.naks_received, endpoint.naks_received};
    root.corrupt_next_lcrc = 2;
    endpoint.corrupt_next_lcrc = 2;
    fork
      send_writes(0, 1, 100, 16);
      send_writes(1, 0, 100, 16);
    join
    env.drain(40000);
    if (root.naks_received == naks_before[0] || endpoint.naks_received == naks_before[1])
      env.fail("the switch sent no Nak for a corrupted LCRC");

    begin_case({"dropped DLLPs, so the switch's replay timers run out, ", delay});
    replays_before = '{root.replays, endpoint.replays};
    root.drop_next_dllps = 8;
    endpoint.drop_next_dllps = 8;
    fork
      send_writes(0, 1, 100, 4);
      send_writes(1, 0, 100, 4);
    join
    env.drain(60000);
    if (root.drop_next_dllps != 0 || endpoint.drop_next_dllps != 0)
      env.fail("not every planned DLLP was dropped");
    progress($sformatf(
             "partner replays: root %0d, port 1 %0d",
             root.replays - replays_before[0],
             endpoint.replays - replays_before[1]
             ));

    // Lose every Ack of the switch for longer than a partner's replay timeout, with no later
    // traffic whose Ack would cover the lost ones
    begin_case({"a lone write each way with the switch's Acks lost, ", delay});
    replays_before = '{root.replays, endpoint.replays};
    root.lose_acks_until = env.cycle + root.replay_timeout + 200;
    endpoint.lose_acks_until = env.cycle + endpoint.replay_timeout + 200;
    void'(env.agents[0].write(port_memory_base(1) + 64'h0040_0000, 4));
    void'(env.agents[1].write(64'h1000_0000 + 64'h0040_0000, 4));
    env.wait_cycles(root.replay_timeout + 400);
    env.drain(20000);
    progress($sformatf(
             "partner timer replays: root %0d, port 1 %0d",
             root.replays - replays_before[0],
             endpoint.replays - replays_before[1]
             ));
    if (root.replays == replays_before[0] || endpoint.replays == replays_before[1])
      env.fail("a partner's replay timer did not run out while the switch's Acks were lost");

    // Four replays of the same TLPs roll REPLAY_NUM over, and the replay goes on
    begin_case({"Acks withheld by port 1 until the switch has replayed four times, ", delay});
    duplicates_before = endpoint.duplicates;
    retrains_before = endpoint.retrain_requests;
    endpoint.hold_acks = 1;
    send_writes(0, 1, WRITES_PER_REPLAY, 16);
    waited = 0;
    while (endpoint.duplicates - duplicates_before < 5 * WRITES_PER_REPLAY && waited < 100000) begin
      env.wait_cycles(100);
      waited += 100;
    end
    progress($sformatf(
             "port 1 received %0d duplicates in %0d cycles, and saw %0d retrain requests",
             endpoint.duplicates - duplicates_before,
             waited,
             endpoint.retrain_requests - retrains_before
             ));
    if (endpoint.duplicates - duplicates_before < 4 * WRITES_PER_REPLAY)
      env.fail("the switch replayed fewer than four times while Acks were withheld");
    endpoint.hold_acks = 0;
    env.drain(40000);

    // The root's TLP at 4,095 is corrupted while its non-posted credits are used up behind
    // port 1. Posted credits would not do, because the reads that advance the sequence number
    // may not pass the writes that wait for them.
    begin_case({"sequence wrap with a Nak of the entry at 4095 while the root is starved, ", delay
               });
    naks_before[0] = root.naks_received;
    advance_root_sequence(12'hF00);
    endpoint.hold_release = '{0, 1, 0};
    root.pass_blocked = 1;
    queue_reads(0, 1, STARVING_READS);
    waited = 0;
    while (root.class_fits(
        FC_NP, 1, 0
    ) && waited < 20000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    if (root.class_fits(FC_NP, 1, 0)) env.fail("the root's non-posted credits were never used up");
    progress($sformatf(
             "root non-posted credits used up at sequence number %03x, %0d reads still queued",
             root.next_tx_seq,
             root.tx_queue.size()
             ));
    root.corrupt_seq = 12'hFFF;
    advance_root_sequence(12'h010, 1);
    env.wait_cycles(2000);
    if (root.corrupt_seq != -1) env.fail("the TLP with sequence number 4095 was never corrupted");
    if (root.naks_received == naks_before[0])
      env.fail("the switch sent no Nak for the corrupted TLP at 4095");
    if (root.class_fits(FC_NP, 1, 0))
      env.fail("the root's non-posted credits came back before the replay at the wrap had run");
    endpoint.hold_release = '{0, 0, 0};
    env.drain(100000);
    root.pass_blocked = 0;
  endtask

  task run();
    bit up;
    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    replay_cases(0, 30);
    replay_cases(80, 200);
  endtask
endclass
