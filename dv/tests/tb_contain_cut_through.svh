// Containment in the middle of a cut-through write

class tb_contain_cut_through extends tb_containment;
  localparam int HOLD_CYCLES = 600;
  localparam int TRACKED_READS = 6;
  localparam int WRITE_DW = 128;
  localparam real PCLK_IN_CLK = 10000.0 / 1876.0;
  int sink = 6;
  int max_shots = 20;
  int next_write;
  longint trigger_latency = 20;
  real request_delay = -1.0;
  bit sending;
  pza_tlp root_writes[$];
  longint root_arrivals[$];

  function new(pza_env test_env, pza_apb test_apb);
    super.new(test_env, test_apb, "tb_contain_cut_through");
    victim = 5;
  endfunction

  // Root writes to the sink every 16 cycles, with peer-to-peer and upstream writes beside them
  task background();
    while (sending) begin
      env.wait_cycles(16);
      if (!sending) break;
      root_writes.push_back(
          env.agents[0].write(
          port_memory_base(sink) + 64'h0080_0000 + 64'(64 * (next_write % 4096)), 16));
      root_arrivals.push_back(-1);
      if (next_write % 2 == 0)
        void'(env.agents[1].write(
            port_memory_base(2) + 64'h0010_0000 + 64'(64 * (next_write % 4096)), 16
        ));
      else void'(env.agents[3].write(64'h1000_0000 + 64'(64 * (next_write % 4096)), 16));
      next_write++;
    end
  endtask

  function bit arrived_at(int p, pza_tlp tlp);
    return env.agents[p].memory.exists(tlp.address) &&
        env.agents[p].memory[tlp.address] == tlp.payload[0];
  endfunction

  function bit arrived(pza_tlp tlp);
    return arrived_at(sink, tlp);
  endfunction

  // Classify a write from the root to the victim by where the trigger met it on the victim's link
  function void classify_into(pza_tlp write, longint rise, longint start_cycle, longint end_cycle,
                              longint drop_cycle, output bit met);
    string outcome;
    met = start_cycle >= 0 && start_cycle < rise && (end_cycle < 0 || end_cycle > rise);
    if (end_cycle >= 0 && end_cycle <= rise) outcome = "delivered before the trigger";
    else if (met && end_cycle >= 0) outcome = "completed across the trigger";
    else if (met) outcome = "cut off";
    else if (end_cycle >= 0) outcome = "started after the trigger and delivered";
    else outcome = "discarded before it started";
    progress($sformatf(
             "write on the root's link from cycle %0d, on port %0d's link in cycles %0d to %0d, link disable requested in cycle %0d: %s",
             write.first_cycle,
             victim,
             start_cycle,
             end_cycle,
             rise,
             outcome
             ));

    // A TLP the egress is already sending is completed while the link stays up
    if (met && (end_cycle < 0 || drop_cycle >= 0 && end_cycle > drop_cycle))
      env.fail($sformatf(
               "the write port %0d was receiving at the trigger was not completed before its link dropped",
               victim
               ));
  endfunction

  // Contain the victim about offset cycles after a 512-byte write starts on its source link.
  // Out of the victim, the sink sees that write nullified only when it was requested cut-through
  // and had not ended when port-down rose. Into the victim, the write is met when the victim's
  // egress has started it and not ended it at the trigger.
  task shot(int index, int offset, bit into_victim, output bit met);
    pza_tlp write;
    pza_tlp reads [$];
    longint sync_cycle, trigger_cycle, quiet_cycles;
    longint rise, drop_cycle, nullified_cycle, answer_cycle, start_cycle, end_cycle;
    int nullified_before, drops_before, nullified;
    int pclk_waits, write_delay, checked, blocked;
    bit delivered, done, receiving;
    string outcome;

    begin_case($sformatf(
               "shot %0d: port %0d contained about %0d cycles into a 512-byte write %s",
               index,
               victim,
               offset,
               into_victim ? "from the root to it" : $sformatf(
                   "from it to port %0d", sink
               )
               ));
    met = 0;

    // Hold root reads at the victim, so its tracker has entries at the trigger
    env.agents[victim].hold_answers = 1;
    for (int i = 0; i < TRACKED_READS; i++)
      reads.push_back(env.agents[0].read(
                      port_memory_base(victim) + 64'h0010_0000 + 64'(64 * (index * 8 + i)), 16));
    env.wait_cycles(400);
    if (env.agents[victim].held_answers.size() < TRACKED_READS)
      env.fail($sformatf(
               "%0d of %0d root reads reached port %0d before the trigger",
               env.agents[victim].held_answers.size(),
               TRACKED_READS,
               victim
               ));

    // Start the background traffic
    root_writes.delete();
    root_arrivals.delete();
    sending = 1;
    fork
      background();
    join_none
    env.wait_cycles(100);

    // Place the trigger on a pclk edge and the write so that the trigger lands offset cycles in
    pclk_waits = 0;
    while (trigger_latency + int'(real'(pclk_waits) * PCLK_IN_CLK) - offset - 1 < 0) pclk_waits++;
    write_delay = int'(trigger_latency) + int'(real'(pclk_waits) * PCLK_IN_CLK) - offset - 1;
    nullified_before = env.partners[sink].nullified_received;
    drops_before = env.link_drops[victim];
    rise = env.link_disable_rise[victim];
    drop_cycle = -1;
    nullified_cycle = -1;
    answer_cycle = -1;
    start_cycle = -1;
    end_cycle = -1;
    receiving = env.partners[victim].in_tlp;
    done = 0;
    @(posedge apb.bus.pclk);
    sync_cycle = env.cycle;
    fork
      begin
        repeat (pclk_waits) @(posedge apb.bus.pclk);
        trigger_and_wait(trigger_cycle, quiet_cycles);
        done = 1;
      end
      begin
        env.wait_cycles(write_delay);
        if (into_victim)
          write = env.agents[0].write(
              port_memory_base(victim) + 64'h0040_0000 + 64'(512 * index), WRITE_DW
          );
        else
          write = env.agents[victim].write(
              port_memory_base(sink) + 64'h0040_0000 + 64'(512 * index), WRITE_DW
          );
      end

      // Watch the sink, the victim's link and the tracked reads until QUIET and the link drop
      begin
        while (!done || drop_cycle < 0 && env.cycle - sync_cycle < 3 * QUIET_LIMIT ||
               answer_cycle < 0 && env.cycle - trigger_cycle < QUIET_LIMIT) begin
          if (nullified_cycle < 0 && env.partners[sink].nullified_received != nullified_before)
            nullified_cycle = env.cycle;
          if (drop_cycle < 0 && env.link_drops[victim] != drops_before) drop_cycle = env.cycle;
          if (into_victim && write != null && start_cycle < 0 && env.partners[victim].in_tlp &&
              !receiving)
            start_cycle = env.partners[victim].rx_frame_start;
          receiving = env.partners[victim].in_tlp;
          if (into_victim && write != null && end_cycle < 0 && arrived_at(victim, write))
            end_cycle = env.cycle;
          if (answer_cycle < 0 && unanswered(reads) == 0) answer_cycle = env.cycle;
          foreach (root_writes[i])
          if (root_arrivals[i] < 0 && arrived(root_writes[i])) root_arrivals[i] = env.cycle;
          env.wait_cycles(1);
        end
      end
    join
    sending = 0;

    // Measure where the trigger landed in the write
    if (env.link_disable_rise[victim] == rise) begin
      env.fail($sformatf("phy_link_disable_req of port %0d never rose after the trigger", victim));
      rise = -1;
    end else rise = env.link_disable_rise[victim];
    if (index == 0 && rise >= 0) trigger_latency = rise - sync_cycle;
    nullified = env.partners[sink].nullified_received - nullified_before;
    if (into_victim) classify_into(write, rise, start_cycle, end_cycle, drop_cycle, met);
    else begin
      delivered = arrived(write);
      if (nullified == 1 && !delivered) outcome = "ended bad at the sink";
      else if (nullified == 0 && delivered) outcome = "delivered whole, it ended before port-down";
      else if (nullified == 0) outcome = "never reached the sink";
      else outcome = "seen more than once";
      progress($sformatf(
               "write on the victim's link in cycles %0d to %0d, link disable requested in cycle %0d (%0d cycles after its start): %s",
               write.first_cycle,
               write.last_cycle,
               rise,
               rise - write.first_cycle,
               outcome
               ));

      // At most one crossing can be cut off, and only the write that was in flight
      if (nullified > 1 || nullified == 1 && delivered)
        env.fail($sformatf(
                 "port %0d saw %0d nullified TLPs and the write %sdelivered; at most one copy may reach it",
                 sink,
                 nullified,
                 delivered ? "" : "not "
                 ));
      met = nullified == 1 && !delivered;

      // Once requested, a write that has not ended must reach the sink ended bad
      if (nullified == 0 && !delivered && request_delay >= 0.0 &&
          real'(rise - write.first_cycle) > request_delay + 3.0)
        env.fail($sformatf(
                 "the trigger came %0d cycles into the write, after its cut-through request (about %0.1f cycles in), yet port %0d never saw it end bad",
                 rise - write.first_cycle,
                 request_delay,
                 sink
                 ));
      if (met && (rise < write.first_cycle || rise > write.last_cycle))
        env.fail($sformatf(
                 "the write was nullified although the trigger came outside it (cycles %0d to %0d)",
                 write.first_cycle,
                 write.last_cycle
                 ));
    end
    if (into_victim && nullified > 0)
      env.fail(
          $sformatf(
          "port %0d saw %0d nullified TLPs, none was sent from port %0d", sink, nullified, victim));

    // The crossing must end while the victim's link is still up
    if (drop_cycle < 0) env.fail($sformatf("the link of port %0d never dropped", victim));
    if (!into_victim && met && drop_cycle >= 0 && nullified_cycle > drop_cycle)
      env.fail($sformatf(
               "the write from port %0d ended bad at port %0d in cycle %0d, after the link dropped in cycle %0d",
               victim,
               sink,
               nullified_cycle,
               drop_cycle
               ));

    // Root writes sent while the victim's link was held up must pass the freed path at once
    checked = 0;
    blocked = 0;
    foreach (root_writes[i]) begin
      if (rise < 0 || drop_cycle < 0) break;
      if (root_writes[i].first_cycle < rise || root_writes[i].first_cycle > drop_cycle - 200)
        continue;
      checked++;
      if (root_arrivals[i] < 0 || root_arrivals[i] > drop_cycle) blocked++;
    end
    progress($sformatf(
             "link dropped %0d cycles after the request; %0d of %0d root writes sent to port %0d meanwhile arrived before the drop",
             drop_cycle - rise,
             checked - blocked,
             checked,
             sink
             ));
    if (checked == 0)
      env.fail($sformatf(
               "no root write to port %0d was sent while port %0d was held up", sink, victim));
    if (blocked > 0)
      env.fail($sformatf(
               "%0d root writes to port %0d waited for the link of port %0d to drop",
               blocked,
               sink,
               victim
               ));

    // Every tracked read is answered within the containment limit
    progress($sformatf(
             "%0d tracked reads, the last answered after %s",
             reads.size(),
             cycles_text(
                 answer_cycle < 0 ? -1 : answer_cycle - trigger_cycle
             )
             ));
    if (answer_cycle < 0 || answer_cycle - trigger_cycle > QUIET_LIMIT)
      env.fail($sformatf(
               "tracked requests of port %0d not all answered within %0d cycles of the trigger",
               victim,
               QUIET_LIMIT
               ));

    // Settle, then bring the victim back
    env.wait_cycles(10);
    victim_tlps_uncertain(trigger_cycle);
    env.drain(40000);
    release_victim();
    env.drain(20000);
  endtask

  // Time the cut-through request of isolated writes from the victim to the sink
  task request_phase();
    int early, late;
    begin_case($sformatf(
               "cut-through request of 512-byte writes from port %0d to port %0d", victim, sink));
    env.latency_split.measuring = 1;
    for (int i = 0; i < 4; i++) begin
      void'(env.agents[victim].write(
          port_memory_base(sink) + 64'h0070_0000 + 64'(512 * i), WRITE_DW
      ));
      env.drain(5000);
    end
    env.latency_split.measuring = 0;
    early = env.latency_split.early_requests[victim][sink];
    late = env.latency_split.late_requests[victim][sink];
    if (env.latency_split.count[0][0] > 0)
      request_delay = real'(env.latency_split.forward_sum[0][0]) /
          real'(env.latency_split.count[0][0]);
    progress($sformatf(
             "%0d of 4 requested before their last beat, %0d after, %0.1f cycles after their start (mean)",
             early,
             late,
             request_delay
             ));
    if (early != 4)
      env.fail($sformatf(
               "%0d of 4 writes from port %0d to port %0d were requested before their last beat, although the ingress bandwidth is the larger",
               early,
               victim,
               sink
               ));
  endtask

  task run();
    bit up;
    bit met;
    int shots = 0;
    bit seen = 0;

    // Train the victim at 16 GT/s and the sink at 8 GT/s. A 512-byte write then spends about
    // 36 cycles on the victim's link, well after its cut-through request, and the slower sink
    // never runs dry inside it.
    begin_case("bring-up and enumeration");
    env.trained_rate[victim] = 4;
    env.trained_rate[sink] = 3;
    env.partners[victim].trained_rate = 4;
    env.partners[sink].trained_rate = 3;
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p < env.model.num_active(); p++)
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
    env.drain(20000);
    request_phase();
    env.phy_down_delay[victim] = HOLD_CYCLES;
    progress($sformatf(
             "the PHY keeps the link of port %0d up %0d cycles after link disable is requested",
             victim,
             HOLD_CYCLES
             ));

    // The first shot measures the trigger latency; the others step the trigger back
    // through the write from its end until one meets it in cut-through
    shot(shots++, 9, 0, met);
    seen = met;
    for (int offset = 33; offset >= 0 && !seen && shots < max_shots; offset -= 3) begin
      shot(shots++, offset, 0, met);
      seen = met;
    end
    if (!seen)
      env.fail($sformatf(
               "in %0d shots the trigger never met the write of port %0d while it crossed cut-through",
               shots,
               victim
               ));

    // Step the trigger back through a root write while the victim's egress sends it
    seen = 0;
    for (int offset = 75; offset >= 25 && !seen && shots < 2 * max_shots; offset -= 5) begin
      shot(shots++, offset, 1, met);
      seen = met;
    end
    if (!seen)
      env.fail(
          $sformatf(
          "the trigger never met a root write while the egress of port %0d was sending it", victim
          ));

    begin_case($sformatf("port %0d carries traffic again after the last release", victim));
    for (int i = 0; i < 20; i++) begin
      void'(env.agents[victim].write(
          port_memory_base(sink) + 64'h0060_0000 + 64'(512 * i), WRITE_DW
      ));
      void'(env.agents[0].read(port_memory_base(victim) + 64'h0090_0000 + 64'(64 * i), 16));
    end
    env.drain(40000);
  endtask
endclass
