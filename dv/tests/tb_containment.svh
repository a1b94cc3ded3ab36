// Containment of one downstream port under full load

class tb_containment extends pza_test_base;
  localparam bit [11:0] CONTAIN_TRIGGER = 12'h008;
  localparam bit [11:0] CONTAIN_RELEASE = 12'h00C;
  localparam bit [11:0] IRQ_STATUS = 12'h014;
  localparam bit [11:0] CONTAIN_STATUS = 12'h080;
  localparam int QUIET_LIMIT = 4000;
  localparam int HELD_READS = 48;
  int victim = 2;
  real offered = 0.95;
  real dip_limit = 0.10;
  int warmup_cycles = 3000;
  int window_cycles = 4000;
  bit stop;
  longint address_index[9];
  pza_tlp root_reads[$];  // root reads to ports other than the victim
  pza_tlp victim_requests[$];  // requests sent to the victim by other ports

  function new(pza_env test_env, pza_apb test_apb, string test_name = "tb_containment");
    super.new(test_name, test_env, test_apb);
    void'($value$plusargs("window_cycles=%d", window_cycles));
  endfunction

  function bit [63:0] next_address(int source, int target_port);
    address_index[source]++;
    if (target_port == 0)
      return 64'h1000_0000 + 64'(source) * 64'h0100_0000 + 64'(256 * (address_index[source] % 4096));
    return port_memory_base(
        target_port
    ) + 64'(source) * 64'h0010_0000 + 64'(256 * (address_index[source] % 4096));
  endfunction

  function int held_reads();
    int count = 0;
    foreach (victim_requests[i])
    if (env.agents[0].outstanding.exists(
            int'(victim_requests[i].tag)
        ) && env.agents[0].outstanding[int'(victim_requests[i].tag)] == victim_requests[i])
      count++;
    return count;
  endfunction

  // TLPs delivered so far between ports other than the victim
  function longint delivered_between();
    longint count = 0;
    for (int p = 0; p < env.model.num_active(); p++)
    if (p != victim) count += env.agents[p].writes_received;
    foreach (root_reads[i])
    if (!(env.agents[0].outstanding.exists(
            int'(root_reads[i].tag)
        ) && env.agents[0].outstanding[int'(root_reads[i].tag)] == root_reads[i]))
      count++;
    return count;
  endfunction

  // Requests to the victim still waiting for their answer
  function int unanswered(pza_tlp requests[$]);
    int count = 0;
    foreach (requests[i]) begin
      for (int p = 0; p < env.model.num_active(); p++)
      if (p != victim && env.agents[p].outstanding.exists(
              int'(requests[i].tag)
          ) && env.agents[p].outstanding[int'(requests[i].tag)] == requests[i])
        count++;
    end
    return count;
  endfunction

  // Offer 95% of the link rate from one port other than the victim
  task source(int p);
    real tokens = 0;
    int  last = env.model.num_active() - 1;
    real rate = offered * env.partners[p].width_dw * 12.0 / 13.0;
    while (!stop) begin
      env.wait_cycles(1);
      tokens += rate;
      while (tokens >= 69.0 && env.partners[p].tx_queue.size() < 4 && env.agents[p].tags_free()) begin
        int target_port;
        pza_tlp tlp;
        if (p == 0) target_port = 1 + $urandom_range(last - 1);
        else if ($urandom_range(1)) target_port = 0;
        else do target_port = 1 + $urandom_range(last - 1); while (target_port == p);
        if (p == 0 && target_port == victim && held_reads() < HELD_READS && $urandom_range(
                3
            ) == 0) begin
          tlp = env.agents[0].read(next_address(0, target_port), 64);
          victim_requests.push_back(tlp);
        end else if (p == 0 && target_port != victim && $urandom_range(3) == 0) begin
          tlp = env.agents[0].read(next_address(0, target_port), 64);
          root_reads.push_back(tlp);
        end else void'(env.agents[p].write(next_address(p, target_port), 64));
        tokens -= 69.0;
      end
      if (tokens > 4 * 69.0) tokens = 4 * 69.0;
    end
  endtask

  // Small reads from the victim to the root
  task victim_source();
    int i = 0;
    while (!stop && env.partners[victim].link_up) begin
      env.wait_cycles(50);
      // Check the link again, since containment may have dropped it during the wait
      if (!stop && env.partners[victim].link_up && env.partners[victim].tx_queue.size() < 4 &&
          env.agents[victim].tags_free())
        void'(env.agents[victim].read(
            64'h1000_0000 + 64'(victim) * 64'h0100_0000 + 64'(64 * i++), 16
        ));
    end
  endtask

  // TLPs from the victim that ended on its link after start may have been refused
  function void victim_tlps_uncertain(longint start);
    pza_tlp late[$];
    foreach (env.scoreboard.by_key[key]) begin
      pza_expect item = env.scoreboard.by_key[key];
      if (item.ingress == victim && (item.source.last_cycle == 0 || item.source.last_cycle >= start))
        late.push_back(item.source);
    end
    env.scoreboard.port_down(victim, late);
  endfunction

  // Name a measured wait, or the bound it ran past when it is -1
  function string cycles_text(longint cycles);
    if (cycles < 0) return $sformatf("more than %0d cycles", 3 * QUIET_LIMIT);
    return $sformatf("%0d cycles", cycles);
  endfunction

  // Trigger by software and wait for QUIET; return the cycles it took
  task trigger_and_wait(output longint trigger_cycle, output longint quiet_cycles);
    bit [31:0] value;
    bit slave_error;
    trigger_cycle = env.cycle;
    env.scoreboard.port_down(victim, '{});
    apb.write(CONTAIN_TRIGGER, 32'(1) << victim, slave_error);
    if (slave_error) env.fail("CONTAIN_TRIGGER write ended with PSLVERR");
    do
      apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    while (!value[3] && env.cycle - trigger_cycle < 3 * QUIET_LIMIT);
    quiet_cycles = env.cycle - trigger_cycle;
    progress($sformatf("CONTAIN_STATUS %08x after %0d cycles", value, quiet_cycles));
    if (!value[3]) quiet_cycles = -1;
    if (value[0] != 1 || value[2:1] != 2'd3)
      env.fail($sformatf("CONTAIN_STATUS %08x, expected triggered by software", value));
    if (!value[3])
      env.fail($sformatf(
               "CONTAIN_STATUS[%0d].QUIET not set within %0d cycles of the trigger",
               victim,
               3 * QUIET_LIMIT
               ));
    else if (quiet_cycles > QUIET_LIMIT)
      env.fail($sformatf(
               "port %0d quiet %0d cycles after the trigger, the limit is %0d",
               victim,
               quiet_cycles,
               QUIET_LIMIT
               ));
    apb.read(IRQ_STATUS, value, slave_error);
    if (!value[victim])
      env.fail($sformatf("IRQ_STATUS %08x lacks the containment of port %0d", value, victim));
  endtask

  task release_victim();
    bit [31:0] value;
    bit slave_error;
    env.agents[victim].hold_answers = 0;
    apb.write(CONTAIN_RELEASE, 32'(1) << victim, slave_error);
    if (slave_error) env.fail("CONTAIN_RELEASE write ended with PSLVERR");
    env.wait_cycles(300);
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(victim);
    apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    if (value[0]) env.fail($sformatf("CONTAIN_STATUS %08x after release", value));
  endtask

  // Every port but the victim offers 95% of its link, and the victim holds the reads it is sent.
  // The figure is the rate of TLPs delivered between the other ports before and after the trigger.
  task load_phase();
    int last = env.model.num_active() - 1;
    longint count_start, count_trigger, count_end;
    longint trigger_cycle, quiet_cycles, answer_cycles;
    real rate_before, rate_after, dip;
    pza_tlp tracked[$];
    int pending;
    int tracked_downs;

    begin_case($sformatf("containment of port %0d by software under 95%% load", victim));
    progress(
        $sformatf(
        "offering 95%% of every link but port %0d's, %0d cycles of warm-up", victim, warmup_cycles
        ));
    env.agents[victim].hold_answers = 1;
    for (int p = 0; p <= last; p++) begin
      automatic int port = p;
      if (p != victim)
        fork
          source(port);
        join_none
    end
    fork
      victim_source();
    join_none
    env.wait_cycles(warmup_cycles);
    count_start = delivered_between();
    env.wait_cycles(window_cycles);
    count_trigger = delivered_between();

    // Snapshot the requests the victim holds, then contain it
    foreach (victim_requests[i])
      if (env.agents[0].outstanding.exists(
              int'(victim_requests[i].tag)
          ) && env.agents[0].outstanding[int'(victim_requests[i].tag)] == victim_requests[i])
        tracked.push_back(victim_requests[i]);
    progress(
        $sformatf(
        "%0d reads held at port %0d; containment by software under load", tracked.size(), victim));
    if (tracked.size() == 0) env.fail("no request was tracked at the victim when it was contained");
    answer_cycles = -1;
    tracked_downs = env.down_tracked[victim];
    fork
      trigger_and_wait(trigger_cycle, quiet_cycles);
      begin
        longint start = env.cycle;
        while (env.cycle - start < 3 * QUIET_LIMIT) begin
          if (unanswered(tracked) == 0) begin
            answer_cycles = env.cycle - start;
            break;
          end
          env.wait_cycles(1);
        end
      end
      begin
        env.wait_cycles(window_cycles);
        count_end = delivered_between();
      end
    join
    progress($sformatf(
             "%0d port-down samples of port %0d with requests tracked",
             env.down_tracked[victim] - tracked_downs,
             victim
             ));
    pending = unanswered(tracked);
    progress($sformatf(
             "%0d of %0d tracked reads unanswered %0d cycles after the trigger",
             pending,
             tracked.size(),
             env.cycle - trigger_cycle
             ));
    if (pending > 0 || answer_cycles < 0 || answer_cycles > QUIET_LIMIT)
      env.fail($sformatf(
               "tracked requests of port %0d not all answered within %0d cycles of the trigger",
               victim,
               QUIET_LIMIT
               ));

    rate_before = 64.0 * real'(count_trigger - count_start) / real'(window_cycles);
    rate_after = 64.0 * real'(count_end - count_trigger) / real'(window_cycles);
    dip = rate_before == 0.0 ? 1.0 : (rate_before - rate_after) / rate_before;
    progress($sformatf(
             "between the other ports: %0.2f DW per cycle before the trigger, %0.2f after, dip %0.1f%% (limit %0.0f%%)",
             rate_before,
             rate_after,
             100.0 * dip,
             100.0 * dip_limit
             ));
    progress($sformatf(
             "port %0d quiet after %s, every tracked read answered after %s (limit %0d cycles)",
             victim,
             cycles_text(
                 quiet_cycles
             ),
             cycles_text(
                 answer_cycles
             ),
             QUIET_LIMIT
             ));
    if (count_trigger == count_start)
      env.fail("no traffic between the other ports before the trigger");
    if (dip > dip_limit)
      env.fail($sformatf(
               "traffic between the other ports dips %0.1f%% after the trigger", 100.0 * dip));

    stop = 1;
    env.wait_cycles(10);
    victim_tlps_uncertain(trigger_cycle);
    env.drain(40000);
  endtask

  // Contain the victim while its 512-byte write crosses cut-through to port 1
  task crossing_phase();
    int attempts = 0;
    bit seen = 0;
    begin_case("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p < env.model.num_active(); p++)
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
    env.drain(20000);

    while (!seen && attempts < 4) begin
      int nullified_before = env.partners[1].nullified_received;
      int nullified;
      longint trigger_cycle, quiet_cycles;
      pza_tlp root_writes[$];
      int missing = 0;
      attempts++;
      begin_case($sformatf(
                 "containment of port %0d while its 512-byte write crosses to port 1, attempt %0d",
                 victim,
                 attempts
                 ));
      stop = 0;
      fork
        begin
          int i = 0;
          while (!stop) begin
            while (env.partners[victim].link_up && env.partners[victim].tx_queue.size() < 4)
            void'(env.agents[victim].write(
                port_memory_base(1) + 64'h0040_0000 + 64'(512 * (i++ % 2048)), 128
            ));
            env.wait_cycles(1);
          end
        end
        begin
          int i = 0;
          while (!stop) begin
            env.wait_cycles(16);
            root_writes.push_back(env.agents[0].write(
                                  port_memory_base(1) + 64'h0080_0000 + 64'(64 * (i++ % 4096)), 16
                                  ));
          end
        end
        begin
          env.wait_cycles(300 + 37 * attempts);
          root_writes.delete();
          trigger_and_wait(trigger_cycle, quiet_cycles);
          env.wait_cycles(1000);
          stop = 1;
        end
      join
      nullified = env.partners[1].nullified_received - nullified_before;
      victim_tlps_uncertain(trigger_cycle);
      env.drain(40000);

      // Root writes sent after the trigger must reach port 1 past the freed path
      foreach (root_writes[i])
      if (!env.agents[1].memory.exists(
              root_writes[i].address
          ) || env.agents[1].memory[root_writes[i].address] != root_writes[i].payload[0])
        missing++;
      progress($sformatf(
               "port 1 saw %0d nullified TLPs; %0d of %0d root writes after the trigger arrived",
               nullified,
               root_writes.size() - missing,
               root_writes.size()
               ));
      if (root_writes.size() == 0 || missing > 0)
        env.fail("root writes to port 1 stopped after the victim was contained");
      if (nullified > 1)
        env.fail($sformatf("%0d crossings nullified, at most one can be", nullified));
      seen = nullified == 1;
      release_victim();
      env.drain(20000);
    end
    if (!seen)
      env.fail($sformatf(
               "in %0d attempts the containment never met a write crossing cut-through", attempts));
  endtask

  task run();
    bit up;
    begin_case("bring-up and enumeration");
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    for (int p = 0; p < 9; p++) env.agents[p].max_payload = 256;
    progress("Max_Payload_Size 256 bytes on every bridge");
    for (int p = 0; p < env.model.num_active(); p++)
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0830);
    env.drain(20000);

    load_phase();

    begin_case($sformatf("release of port %0d, which must come back and carry traffic", victim));
    release_victim();
    for (int i = 0; i < 50; i++) begin
      void'(env.agents[0].write(port_memory_base(victim) + 64'h80000 + 64'(64 * i), 16));
      void'(env.agents[0].read(port_memory_base(victim) + 64'h80000 + 64'(64 * i), 16));
    end
    env.drain(40000);

    crossing_phase();
  endtask
endclass
