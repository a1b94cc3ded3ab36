// Peer-to-peer traffic into a port taken down by Link Disable

class tb_port_down_writes extends pza_test_base;
  localparam bit [11:0] LINK_CONTROL = 12'h058;
  localparam int SOURCE = 1;
  localparam int TARGET = 2;
  localparam real BACKLOG_SHARE = 0.9;
  localparam bit [2:0] RELAXED_ORDERING = 3'b010;
  int down_lengths[$] = '{150, 400, 100, 1000, 250, 2000, 120, 600, 100, 300};
  bit feeding;
  bit hold_peer;
  bit stuck;  // a Link Control write went unanswered, so later rounds would mean nothing
  pza_tlp peer_writes[$];
  pza_tlp peer_reads[$];
  pza_tlp peer_queued[$];
  int busy_reads;
  int busy_completions;
  bit counting;
  int counted_cycles;
  int backlog_cycles;
  longint down_from[$];  // per round, from the completion of the setting write
  longint down_until[$];  // to the cycle the clearing write was queued

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_port_down_writes", test_env, test_apb);
  endfunction

  // Peer TLPs queued at the source partner that have not gone on the wire yet
  function int peer_waiting();
    pza_tlp waiting[$];
    foreach (peer_queued[i]) if (peer_queued[i].first_cycle == 0) waiting.push_back(peer_queued[i]);
    peer_queued = waiting;
    return peer_queued.size();
  endfunction

  // Move a TLP just queued at the source partner to the head of its queue. The partner looks only
  // 64 TLPs ahead for one with credit, and the busy traffic keeps more than that queued.
  function void to_front(pza_tlp tlp);
    pza_link_partner link = env.partners[SOURCE];
    void'(link.tx_queue.pop_back());
    link.tx_queue.push_front(tlp);
    peer_queued.push_back(tlp);
  endfunction

  // Queue a 64-byte write every cycle and a 64-byte read every eighth
  task peer_stream();
    int step = 0;
    while (feeding) begin
      if (!hold_peer && peer_waiting() < 8) begin
        pza_tlp tlp;
        tlp = env.agents[SOURCE].write(port_memory_base(TARGET) + 64'(64 * peer_writes.size()), 16);
        peer_writes.push_back(tlp);
        to_front(tlp);
        if (step % 8 == 0 && env.agents[SOURCE].tags_free()) begin
          tlp = env.agents[SOURCE].read(
              port_memory_base(TARGET) + 64'h0080_0000 + 64'(64 * peer_reads.size()), 16);
          peer_reads.push_back(tlp);
          to_front(tlp);
        end
        step++;
      end
      env.wait_cycles(1);
    end
  endtask

  // A TLP waiting at the source partner without receive credit means the ingress is full
  function bit source_blocked();
    pza_link_partner link = env.partners[SOURCE];
    foreach (link.tx_queue[i])
    if (!link.class_fits(link.tx_queue[i].fc_class(), 1, link.tx_queue[i].data_credits())) return 1;
    return 0;
  endfunction

  // Keep the source ingress busy with short reads to the root and completions to root reads.
  // The root reads carry Relaxed Ordering so that their completions can pass the peer writes
  // queued ahead of them while port 1 lacks posted credit. Without it the completions wait as long
  // as port 2 is down, the root reads fill the tracker of port 1 and then every non-posted credit
  // of port 0, and the root sends nothing more.
  task busy_traffic();
    while (feeding) begin
      if (counting) begin
        counted_cycles++;
        if (source_blocked()) backlog_cycles++;
      end
      while (env.partners[SOURCE].tx_queue.size() < 24 && env.agents[SOURCE].outstanding.num() < 600) begin
        void'(env.agents[SOURCE].read(64'h1000_0000 + 64'(4 * (busy_reads % 8192)), 1));
        busy_reads++;
      end
      while (env.partners[0].tx_queue.size() < 16 && env.agents[0].outstanding.num() < 600) begin
        void'(env.agents[0].read(
            port_memory_base(SOURCE) + 64'(4 * (busy_completions % 8192)), 1, RELAXED_ORDERING
        ));
        busy_completions++;
      end
      env.wait_cycles(1);
    end
  endtask

  // Write Link Control of the target bridge and fail unless it completes successfully. Drop the
  // completions of earlier root reads first, because one of them may carry the same tag.
  task link_disable(bit set, output bit answered);
    string what = set ? "setting" : "clearing";
    pza_tlp request, completion;
    env.agents[0].completions.delete();
    request = pza_tlp::cfg_request(
        1,
        1,
        bridge_target(
            TARGET
        ),
        LINK_CONTROL,
        pza_ref_model::byte_swap(
            set ? 32'h0000_0010 : 32'h0
        ),
        4'b0011,
        root_id,
        env.agents[0].allocate_tag()
    );
    env.agents[0].request(request);
    env.wait_completion(env.agents[0], request, 5000, completion);
    answered = completion != null;
    if (completion == null)
      progress($sformatf(
               "the %s write %s, on the wire at cycle %0d, is not answered; the root still queues %0d TLPs",
               what,
               request.describe(),
               request.first_cycle,
               env.partners[0].tx_queue.size()
               ));
    else if (completion.status != 0)
      env.fail(
          $sformatf(
          "%s Link Disable of bridge %0d completed with status %0d", what, TARGET, completion.status
          ));
  endtask

  // Take the target down for a number of cycles and bring it back, with the peer stream running
  task down_round(int round, int length);
    longint set_done, clear_sent, waited;
    bit  answered;
    int  late_writes = 0;
    int  late_reads = 0;
    real backlog;

    begin_case($sformatf(
               "round %0d: port %0d down by Link Disable for %0d cycles", round, TARGET, length));

    // Hold the peer stream while the setting write is in flight, because the model applies it
    // when the write goes on the wire and the switch only at its commit
    hold_peer = 1;
    while (peer_waiting() > 0) env.wait_cycles(1);

    // Let Set_Slot_Power_Limit of the last link-up arrive first, because port_down forgets it
    waited = 0;
    while (env.scoreboard.switch_messages.exists(
        TARGET
    ) && env.scoreboard.switch_messages[TARGET].size() > 0 && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (waited >= 3000)
      env.fail($sformatf("Set_Slot_Power_Limit did not reach port %0d within 3000 cycles", TARGET));

    // Take the TLPs already sent toward the port as optional from here, because the switch may
    // drain them from the commit on, before the link drops
    env.scoreboard.port_down(TARGET, '{});
    link_disable(1, answered);
    set_done  = env.cycle;
    hold_peer = 0;
    if (!answered) begin
      stuck = 1;
      return;
    end
    counted_cycles = 0;
    backlog_cycles = 0;
    counting = 1;

    // Wait for the PHY to drop the link
    waited = 0;
    while (env.partners[TARGET].link_up && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[TARGET].link_up) begin
      env.fail($sformatf(
               "the link of port %0d is still up 2000 cycles after Link Disable was set", TARGET));
      return;
    end
    if (env.cycle - set_done < length) env.wait_cycles(int'(length - (env.cycle - set_done)));

    // TLPs on the wire from here on may meet the port up again, so the model takes it as up
    clear_sent = env.cycle;
    counting = 0;
    backlog = counted_cycles == 0 ? 0.0 : real'(backlog_cycles) / real'(counted_cycles);
    env.model.port_down[TARGET] = 0;
    link_disable(0, answered);
    if (!answered) begin
      stuck = 1;
      return;
    end
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(TARGET);

    // Count what went on the wire while the port was down; deliveries are checked after the drain
    down_from.push_back(set_done);
    down_until.push_back(clear_sent);
    foreach (peer_writes[i])
      if (peer_writes[i].first_cycle >= set_done && peer_writes[i].first_cycle < clear_sent)
        late_writes++;
    foreach (peer_reads[i])
      if (peer_reads[i].first_cycle >= set_done && peer_reads[i].first_cycle < clear_sent)
        late_reads++;
    progress($sformatf(
             "%0d writes and %0d reads went on the wire while port %0d was down, port %0d waited for credits in %0.1f%% of those cycles",
             late_writes,
             late_reads,
             TARGET,
             SOURCE,
             100.0 * backlog
             ));
    if (late_writes == 0)
      env.fail($sformatf("no peer-to-peer write went on the wire while port %0d was down", TARGET));
    if (late_reads == 0)
      env.fail($sformatf("no peer-to-peer read went on the wire while port %0d was down", TARGET));
    env.check_rate("source_backlog", $sformatf("round %0d", round), backlog, BACKLOG_SHARE);
  endtask

  // A write sent while the port was down must never have reached it
  function void check_late_writes();
    int arrived = 0;
    foreach (peer_writes[i]) begin
      pza_tlp tlp = peer_writes[i];
      foreach (down_from[round]) begin
        if (tlp.first_cycle < down_from[round] || tlp.first_cycle >= down_until[round]) continue;
        if (env.agents[TARGET].memory.exists(
                tlp.address
            ) && env.agents[TARGET].memory[tlp.address] == tlp.payload[0]) begin
          arrived++;
          if (arrived <= 5)
            env.fail($sformatf(
                     "%s went on the wire at cycle %0d while port %0d was down (round %0d, cycles %0d to %0d) and reached it",
                     tlp.describe(),
                     tlp.first_cycle,
                     TARGET,
                     round,
                     down_from[round],
                     down_until[round]
                     ));
        end
      end
    end
    progress($sformatf("%0d writes sent while port %0d was down reached it", arrived, TARGET));
    if (arrived > 0)
      env.fail($sformatf("%0d writes sent while port %0d was down reached it", arrived, TARGET));
  endfunction

  task run();
    bit up;

    set_partner_credits(0, 0, 0, 0);
    env.partners[SOURCE].pass_blocked = 1;
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("peer stream and busy traffic with port 2 up");
    feeding = 1;
    fork
      peer_stream();
      busy_traffic();
    join_none
    env.wait_cycles(500);
    foreach (down_lengths[round]) if (!stuck) down_round(round, down_lengths[round]);

    begin_case("peer stream with port 2 up again, then drain");
    env.wait_cycles(500);
    feeding = 0;
    env.wait_cycles(4);
    env.drain(60000);
    progress($sformatf(
             "%0d peer writes, %0d peer reads, %0d reads to the root, %0d root reads sent",
             peer_writes.size(),
             peer_reads.size(),
             busy_reads,
             busy_completions
             ));
    check_late_writes();
  endtask
endclass
