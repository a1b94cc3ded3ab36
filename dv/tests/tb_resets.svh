// Core, APB, link and bridge resets, alone and in mid-traffic

class tb_resets extends pza_test_base;
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] STRAP = 12'h004;
  localparam bit [11:0] TRACKER_TIMEOUT = 12'h010;
  localparam bit [11:0] CONTAIN_STATUS = 12'h080;
  localparam bit [11:0] P2P_MASK = 12'h0C0;
  localparam bit [11:0] UNMAPPED = 12'h01C;
  localparam int QUIET_LIMIT = 4000;
  localparam int DROP_LIMIT = 2000;
  localparam int ROUTE_MARGIN = 50;
  // A queued TLP follows the DLLPs the partner sends on entering DL_Active within a beat or two
  localparam int FIRST_BEAT_LIMIT = 4;
  bit hold_traffic;
  bit hold_upstream_writes;
  int first_writes;
  pza_tlp peer_sent[$];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_resets", test_env, test_apb);
  endfunction

  task check_register(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    bit slave_error;
    apb.read(address, value, slave_error);
    if (slave_error || value != expected)
      env.fail($sformatf(
               "%s reads %08x (PSLVERR %0d), expected %08x", what, value, slave_error, expected));
  endtask

  // TLPs the partners still hold or the scoreboard still waits for
  function int in_flight();
    int count = env.scoreboard.outstanding();
    for (int p = 0; p < 9; p++) if (env.model.active(p)) count += env.partners[p].tx_queue.size();
    return count;
  endfunction

  // Fail unless the reset about to be applied meets traffic
  function void expect_traffic(string what);
    int count = in_flight();
    progress($sformatf("%0d TLPs in flight when %s begins", count, what));
    if (count == 0) env.fail($sformatf("no traffic was in flight when %s began", what));
  endfunction

  // Root reads to the window of port p that still wait for their completion
  function void reads_to_port(int p, ref pza_tlp reads[$]);
    reads.delete();
    foreach (env.agents[0].outstanding[tag]) begin
      pza_tlp tlp = env.agents[0].outstanding[tag];
      if (tlp.is_mem() && !tlp.has_data() && tlp.address >= port_memory_base(
              p
          ) && tlp.address < port_memory_base(
              p
          ) + 64'h0100_0000)
        reads.push_back(tlp);
    end
  endfunction

  function int unanswered(pza_tlp reads[$]);
    int count = 0;
    foreach (reads[i])
    if (env.agents[0].outstanding.exists(
            int'(reads[i].tag)
        ) && env.agents[0].outstanding[int'(reads[i].tag)] == reads[i])
      count++;
    return count;
  endfunction

  // Port 1 writes only while its link is up, so a write queued while it is down goes out first
  task traffic(int count);
    for (int i = 0; i < count; i++) begin
      while (env.partners[0].tx_queue.size() > 8 ||
             env.partners[1].link_up && env.partners[1].tx_queue.size() > 8 || hold_traffic)
      env.wait_cycles(1);
      void'(env.agents[0].write(port_memory_base(1 + i % 2) + 64'(64 * i), 16));
      void'(env.agents[0].read(port_memory_base(1 + i % 2) + 64'(64 * i), 16));
      if (env.partners[1].link_up && !hold_upstream_writes)
        void'(env.agents[1].write(64'h1000_0000 + 64'(64 * i), 16));
    end
  endtask

  // Peer-to-peer writes from port 2 to port 1
  task peer_writes(int count);
    for (int i = 0; i < count; i++) begin
      while (env.partners[2].tx_queue.size() > 8 || hold_traffic) env.wait_cycles(1);
      peer_sent.push_back(env.agents[2].write(port_memory_base(1) + 64'h0010_0000 + 64'(64 * i), 16
                          ));
      env.wait_cycles(4);
    end
  endtask

  // Send a configuration write to bridge p and, right behind it, a memory read through the port
  task write_then_read(int p, bit [11:0] offset, bit [31:0] value, bit [3:0] byte_enable,
                       output bit [2:0] write_status, output bit [2:0] read_status);
    pza_tlp write_request, read_request, completion;
    env.agents[0].completions.delete();
    write_request = pza_tlp::cfg_request(
        1,
        1,
        bridge_target(
            p
        ),
        offset,
        pza_ref_model::byte_swap(
            value
        ),
        byte_enable,
        root_id,
        env.agents[0].allocate_tag()
    );
    env.agents[0].request(write_request);
    read_request = env.agents[0].read(port_memory_base(p) + 64'h0020_0000, 16);

    // From the clearing write on, port p is down only while its link is, and the scoreboard
    // already takes TLPs to it as uncertain; the read right behind is checked for UR below
    env.model.port_down[p] = 0;
    env.wait_completion(env.agents[0], write_request, 5000, completion);
    write_status = completion == null ? 3'b111 : completion.status;
    env.wait_completion(env.agents[0], read_request, 5000, completion);
    read_status = completion == null ? 3'b111 : completion.status;
  endtask

  // Requests that partner p has queued or sent without an Ack
  function int requests_unacknowledged(int p);
    pza_link_partner partner = env.partners[p];
    int count = 0;
    foreach (partner.tx_queue[i]) if (!partner.tx_queue[i].is_cpl()) count++;
    foreach (partner.replay_buffer[i]) if (!partner.replay_buffer[i].tlp.is_cpl()) count++;
    return count;
  endfunction

  // Wait until the PHY model has taken the link of port p down
  task wait_link_drop(int p, string what);
    int waited = 0;
    while (env.partners[p].link_up && waited < DROP_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[p].link_up)
      env.fail($sformatf(
               "the link of port %0d did not drop within %0d cycles of %s", p, DROP_LIMIT, what));
  endtask

  // Queue a write of port 1 while its link is down, so it goes out in the first cycle of
  // DL_Active, when the specification lets the partner send
  function pza_tlp queue_first_write();
    first_writes++;
    return env.agents[1].write(64'h1000_0000 + 64'h0080_0000 + 64'(64'h1000 * first_writes), 16);
  endfunction

  // The first write of port 1 must have waited for DL_Active, gone out at once and reached the
  // root, as the model routes it, with no replay
  function void check_first_write(pza_tlp first, int replays_before, string what);
    pza_link_partner partner = env.partners[1];
    longint delay = first.first_cycle - partner.active_cycle;
    progress($sformatf(
             "the first write of port 1 after %s went on the wire %0d cycles after DL_Active, %0d TLPs were waiting",
             what,
             delay,
             partner.queued_at_active
             ));
    if (partner.queued_at_active == 0 || delay < 0 || delay > FIRST_BEAT_LIMIT)
      env.fail($sformatf(
               "the first write of port 1 after %s was not sent in the first cycles of DL_Active (%0d cycles after it, %0d TLPs waiting)",
               what,
               delay,
               partner.queued_at_active
               ));
    check_no_replay(1, replays_before, $sformatf("the first write of port 1 after %s", what));
    if (!env.agents[0].memory.exists(
            first.address
        ) || env.agents[0].memory[first.address] != first.payload[0])
      env.fail($sformatf("the first write of port 1 after %s did not reach the root", what));
  endfunction

  // A good TLP is acknowledged within the AckNak latency, so the partner never has to replay it
  function void check_no_replay(int p, int replays_before, string what);
    if (env.partners[p].replays != replays_before)
      env.fail($sformatf(
               "%s was not acknowledged in time: %s replayed %0d times",
               what,
               env.partners[p].name,
               env.partners[p].replays - replays_before
               ));
  endfunction

  // Poll CONTAIN_STATUS of port p until QUIET; return the cycles it took, or -1
  task wait_quiet(int p, longint start, output longint quiet_cycles);
    bit [31:0] value;
    bit slave_error;
    quiet_cycles = -1;
    while (env.cycle - start < QUIET_LIMIT) begin
      apb.read(CONTAIN_STATUS + 12'(4 * p), value, slave_error);
      if (!slave_error && value[3]) begin
        quiet_cycles = env.cycle - start;
        return;
      end
    end
  endtask

  // DL_Down of port 1 alone in mid-traffic. The down handling must finish while the link is
  // down, and the first TLP of port 1 after DL_Active must pass.
  task link_down_alone();
    bit [31:0] value;
    pza_tlp first;
    pza_tlp reads[$];
    longint drop_cycle, quiet_cycles, answer_cycles;
    int replays_before;

    begin_case("DL_Down of port 1 alone in mid-traffic");
    fork
      traffic(200);
      begin
        // Hold the endpoint's answers for a while, so the tracker has entries when the link drops
        env.wait_cycles(100);
        env.agents[1].hold_answers = 1;
        env.wait_cycles(100);
        expect_traffic("the DL_Down of port 1");
        reads_to_port(1, reads);
        drop_cycle = env.cycle;
        env.hold_link_down[1] = 1;
        env.wait_cycles(1);
        env.agents[1].hold_answers = 0;
        wait_quiet(1, drop_cycle, quiet_cycles);
        progress($sformatf("port 1 QUIET %0d cycles after its link dropped", quiet_cycles));
        if (quiet_cycles < 0)
          env.fail($sformatf(
                   "CONTAIN_STATUS[1].QUIET not set within %0d cycles of the link drop, while the link is held down",
                   QUIET_LIMIT
                   ));

        // Every read that was on its way to port 1 is answered while the link is still down
        answer_cycles = -1;
        while (env.cycle - drop_cycle < QUIET_LIMIT + 1000) begin
          if (unanswered(reads) == 0) begin
            answer_cycles = env.cycle - drop_cycle;
            break;
          end
          env.wait_cycles(1);
        end
        progress($sformatf(
                 "%0d root reads to port 1 pending at the drop, %0d unanswered after %0d cycles",
                 reads.size(),
                 unanswered(
                     reads
                 ),
                 env.cycle - drop_cycle
                 ));
        if (reads.size() == 0) env.fail("no root read to port 1 was pending when its link dropped");
        if (answer_cycles < 0)
          env.fail($sformatf(
                   "%0d root reads to port 1 pending at the drop got neither UR nor CA within %0d cycles, while the link is held down",
                   unanswered(
                       reads
                   ),
                   QUIET_LIMIT + 1000
                   ));

        // Queue the first write before the link returns, so it is the first TLP after DL_Active
        first = queue_first_write();
        replays_before = env.partners[1].replays;
        env.hold_link_down[1] = 0;
      end
    join
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(1);
    env.drain(40000);
    check_first_write(first, replays_before, "its DL_Down");
    progress("bridge 1 keeps its registers through the DL_Down");
    for (int r = 6; r < 12; r++) config_read(1, bridge_target(1), 12'(4 * r), value);
  endtask

  // Secondary Bus Reset or Link Disable of bridge 1 alone, while port 2 writes to port 1
  task port_reset_alone(string what, bit [11:0] offset, bit [31:0] set_value,
                        bit [3:0] byte_enable);
    bit [31:0] ignored;
    bit [2:0] write_status, read_status;
    longint set_done, clear_sent;
    int late = 0;
    int arrived = 0;
    pza_tlp first;
    int replays_before;

    begin_case($sformatf("%s of bridge 1 alone, while port 2 writes to port 1", what));
    fork
      traffic(60);
      peer_writes(150);
      begin
        bit [2:0] status;
        env.wait_cycles(200);

        // Hold other traffic while the write is in flight, because the model applies it when sent
        hold_traffic = 1;
        env.wait_cycles(100);
        config_access(1, 1, bridge_target(1), offset, set_value, ignored, status, byte_enable);
        if (status != 0) env.fail($sformatf("setting %s completed with status %0d", what, status));
        set_done = env.cycle;
        hold_traffic = 0;

        // Queue the first write of port 1 once its link is down, which clears its queue
        wait_link_drop(1, what);
        first = queue_first_write();
        replays_before = env.partners[1].replays;
        env.wait_cycles(300);
        clear_sent = env.cycle;
        write_then_read(1, offset, 32'h0, byte_enable, write_status, read_status);
        progress($sformatf(
                 "%s cleared; the read right behind it completed with status %0d", what, read_status
                 ));
        if (write_status != 0)
          env.fail($sformatf("clearing %s completed with status %0d", what, write_status));
        if (read_status != 3'b001)
          env.fail($sformatf(
                   "the first read to port 1 after %s ended completed with status %0d, expected UR",
                   what,
                   read_status
                   ));
      end
    join
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(1);
    env.drain(40000);
    check_first_write(first, replays_before, what);

    // Writes that went on the wire after the set had committed and before the clearing write
    // was sent were routed while the port was down, so they are dropped, never delivered later
    foreach (peer_sent[i]) begin
      pza_tlp tlp = peer_sent[i];
      if (tlp.first_cycle < set_done || tlp.first_cycle >= clear_sent) continue;
      late++;
      if (env.agents[1].memory.exists(
              tlp.address
          ) && env.agents[1].memory[tlp.address] == tlp.payload[0]) begin
        arrived++;
        if (arrived <= 5)
          env.fail($sformatf(
                   "%s sent on the wire at cycle %0d, while %s was set (cycles %0d to %0d), reached port 1",
                   tlp.describe(),
                   tlp.first_cycle,
                   what,
                   set_done,
                   clear_sent
                   ));
      end
    end
    progress($sformatf(
             "%0d peer-to-peer writes went on the wire while %s was set, %0d delivered",
             late,
             what,
             arrived
             ));
    if (late == 0)
      env.fail($sformatf("no peer-to-peer write went on the wire while %s was set", what));
    if (arrived > 0)
      env.fail($sformatf("%0d writes sent while %s was set reached port 1", arrived, what));
    peer_sent.delete();
    config_read(1, bridge_target(1), offset, ignored);
  endtask

  // Secondary Bus Reset of the upstream bridge alone in mid-traffic. Every downstream bridge
  // returns to its reset values and every downstream link is hot reset.
  task upstream_secondary_reset_alone();
    int drops_before[9];
    bit [31:0] ignored;
    bit [2:0] status;
    pza_tlp write_request, read_request, completion;
    bit [31:0] expected;

    begin_case("Secondary Bus Reset of the upstream bridge alone in mid-traffic");
    fork
      traffic(1000);
      begin
        env.wait_cycles(300);

        // Stop the writes of port 1 and let them be acknowledged and routed while the root's
        // traffic goes on. A write routed after the commit meets Bus Master Enable clear in the
        // reset bridge and is dropped, and the model, which resets its bridges only when the
        // write has completed, would still expect it at the root.
        hold_upstream_writes = 1;
        for (int waited = 0; requests_unacknowledged(1) > 0 && waited < QUIET_LIMIT; waited++)
        env.wait_cycles(1);
        if (requests_unacknowledged(1) > 0)
          env.fail(
              $sformatf(
              "port 1 still had requests unacknowledged %0d cycles after it stopped", QUIET_LIMIT));
        env.wait_cycles(ROUTE_MARGIN);
      end
    join_any
    disable fork;
    expect_traffic("the Secondary Bus Reset of the upstream bridge");
    for (int p = 0; p < 9; p++) drops_before[p] = env.link_drops[p];
    config_access(1, 0, bridge_target(0), 12'h03C, 32'h0040_0000, ignored, status, 4'b1100);
    if (status != 0)
      env.fail($sformatf(
               "setting the upstream Secondary Bus Reset completed with status %0d", status));

    // The model knows no upstream Secondary Bus Reset, so its downstream bridges are reset here
    for (int p = 1; p < 9; p++)
      if (env.model.active(p))
        env.model.bridge[p] = new(
            p,
            env.model.port_width(
                p
            ),
            env.model.vendor_id,
            env.model.device_id,
            env.model.revision_id
        );
    env.wait_cycles(300);

    // Clear it and read bridge 1 right behind the clearing write
    env.agents[0].completions.delete();
    write_request = pza_tlp::cfg_request(1, 0, bridge_target(0), 12'h03C, 32'h0, 4'b1100, root_id,
                                         env.agents[0].allocate_tag());
    env.agents[0].request(write_request);
    expected = env.model.bridge[1].read('h18 / 4);
    read_request = pza_tlp::cfg_request(0, 1, bridge_target(1), 12'h018, 0, 4'hF, root_id,
                                        env.agents[0].allocate_tag());
    env.agents[0].request(read_request);
    env.wait_completion(env.agents[0], write_request, 5000, completion);
    if (completion == null || completion.status != 0)
      env.fail("clearing the upstream Secondary Bus Reset got no successful completion");
    env.wait_completion(env.agents[0], read_request, 5000, completion);
    if (completion == null || completion.status != 0)
      env.fail(
          "the first read of bridge 1 after the upstream Secondary Bus Reset got no successful completion");
    else if (pza_ref_model::byte_swap(completion.payload[0]) != expected)
      env.fail($sformatf(
               "bridge 1 bus numbers read %08x in the first access after the upstream Secondary Bus Reset, the model's reset value is %08x",
               pza_ref_model::byte_swap(
                   completion.payload[0]
               ),
               expected
               ));
    env.wait_link_active(20000);
    env.wait_cycles(200);
    for (int p = 1; p < 9; p++)
      if (env.model.active(p) && env.link_drops[p] == drops_before[p])
        env.fail($sformatf(
                 "the link of port %0d never dropped, so no hot reset was requested on it", p));
    for (int p = 1; p < 9; p++) if (env.model.active(p)) env.port_settled(p);
    env.drain(40000);
    hold_upstream_writes = 0;
    enumerate();
    if (!enumerated) return;
    traffic(40);
    env.drain(40000);
  endtask

  // Reset of the upstream port alone, by DL_Down or by a hot reset from the PHY. The bridges
  // return to their reset values and every downstream link is hot reset.
  task upstream_reset_alone(bit hot_reset);
    string what = hot_reset ? "hot reset of the upstream port" : "DL_Down of the upstream port";
    int drops_before[9];
    int replays_before;
    bit [31:0] expected;
    pza_tlp request, completion;

    begin_case($sformatf("%s alone in mid-traffic", what));
    fork
      traffic(1000);
      env.wait_cycles(300);
    join_any
    disable fork;
    expect_traffic($sformatf("the %s", what));
    for (int p = 0; p < 9; p++) drops_before[p] = env.link_drops[p];
    if (hot_reset) begin
      env.hot_reset[0] = 1;
      env.wait_cycles(1);
    end else env.link_dropped(0);
    env.model.reset();
    env.wait_cycles(200);

    // The downstream ports went down meanwhile, and whatever their handling made for port 0 is
    // discarded with the rest
    env.upstream_reset();

    // Queue the first access before the link returns, so it goes out in its first cycle
    expected = env.model.bridge[0].read('h18 / 4);
    env.agents[0].completions.delete();
    request = pza_tlp::cfg_request(0, 0, bridge_target(0), 12'h018, 0, 4'hF, root_id,
                                   env.agents[0].allocate_tag());
    env.agents[0].request(request);
    replays_before = env.partners[0].replays;
    if (hot_reset) env.hot_reset[0] = 0;
    else env.partners[0].set_link(1);
    env.wait_completion(env.agents[0], request, 5000, completion);
    check_no_replay(0, replays_before, $sformatf("the first configuration read after the %s", what
                    ));
    if (completion == null || completion.status != 0)
      env.fail($sformatf(
               "the first configuration read after the %s got no successful completion", what));
    else if (pza_ref_model::byte_swap(completion.payload[0]) != expected)
      env.fail($sformatf(
               "bus numbers read %08x in the first access after the %s, the model's reset value is %08x",
               pza_ref_model::byte_swap(
                   completion.payload[0]
               ),
               what,
               expected
               ));
    env.wait_link_active(20000);
    env.wait_cycles(200);
    for (int p = 1; p < 9; p++)
      if (env.model.active(p) && env.link_drops[p] == drops_before[p])
        env.fail($sformatf(
                 "the link of port %0d never dropped, so no hot reset was requested on it", p));
    for (int p = 0; p < 9; p++) if (env.model.active(p)) env.port_settled(p);
    env.drain(40000);
    enumerate();
    if (!enumerated) return;
    traffic(40);
    env.drain(40000);
  endtask

  // APB reset alone in mid-traffic, abandoning a write to TRACKER_TIMEOUT
  task apb_reset_alone();
    bit [31:0] value;
    bit slave_error;

    begin_case("APB reset alone in mid-traffic, with a write in flight");
    fork
      traffic(100);
      begin
        int responses = 0;
        env.wait_cycles(100);
        expect_traffic("the APB reset");
        apb.begin_write(TRACKER_TIMEOUT, 32'h0000_4321);
        env.apb_reset_request = 1;
        apb.abandon();

        // The abandoned write must get no response while presetn is asserted
        repeat (10) begin
          @(posedge apb.bus.pclk);
          if (apb.bus.pready === 1'b1) responses++;
        end
        if (responses > 0)
          env.fail($sformatf(
                   "PREADY was high in %0d pclk cycles while presetn was asserted", responses));
        env.apb_reset_request = 0;

        // Start the access on the first pclk edge after presetn rises
        @(negedge apb.bus.pclk);
        apb.read(TRACKER_TIMEOUT, value, slave_error);
        progress($sformatf("first access after the APB reset reads TRACKER_TIMEOUT %08x", value));
        if (slave_error || (value != 32'h0000_1234 && value != 32'h0000_4321))
          env.fail($sformatf(
                   "TRACKER_TIMEOUT reads %08x (PSLVERR %0d) in the first access after an APB reset, expected the old value 00001234 or the abandoned write 00004321",
                   value,
                   slave_error
                   ));
        check_register(TRACKER_TIMEOUT, value, "TRACKER_TIMEOUT in the second access");
        apb.write(TRACKER_TIMEOUT, 32'h0000_1234, slave_error);
        check_register(TRACKER_TIMEOUT, 32'h0000_1234, "TRACKER_TIMEOUT after a write");
      end
    join
    env.drain(40000);
  endtask

  // Core reset in mid-traffic; APB accesses during it end with PSLVERR
  task core_reset_alone();
    bit up;
    bit [31:0] value;
    bit slave_error;
    bit [31:0] expected;
    int replays_before;
    pza_tlp request, completion;

    begin_case("core reset in mid-traffic");
    fork
      traffic(1000);
      env.wait_cycles(400);
    join_any
    disable fork;
    expect_traffic("the core reset");
    env.outputs_high_in_reset = 0;
    env.core_reset_begin();
    env.wait_cycles(30);
    if (env.outputs_high_in_reset > 0)
      env.fail(
          $sformatf(
          "an output was high in %0d cycles while rst_n was asserted", env.outputs_high_in_reset));
    apb.read(ID, value, slave_error);
    if (!slave_error || value != 0)
      env.fail($sformatf("APB read during core reset gives %08x, PSLVERR %0d", value, slave_error));

    // Queue a read of the bus numbers and raise every link with the release, so the links and
    // the read meet the core as soon as it honors its inputs
    expected = env.model.bridge[0].read('h18 / 4);
    request = pza_tlp::cfg_request(0, 0, bridge_target(0), 12'h018, 0, 4'hF, root_id,
                                   env.agents[0].allocate_tag());
    env.agents[0].request(request);
    replays_before = env.partners[0].replays;
    for (int p = 0; p < 9; p++) if (env.model.active(p)) env.partners[p].set_link(1);
    env.core_reset_request = 0;

    // Until the release has crossed into pclk an access may still end with PSLVERR, and then reads zero
    progress("first APB access after the core reset, then the registers are back at reset values");
    apb.read(TRACKER_TIMEOUT, value, slave_error);
    if (slave_error ? value != 0 : value != 32'h0000_FFFF)
      env.fail($sformatf(
               "first APB read of TRACKER_TIMEOUT after the core reset gives %08x with PSLVERR %0d",
               value,
               slave_error
               ));
    check_register(ID, 32'h505A_0100, "ID after the core reset");
    check_register(TRACKER_TIMEOUT, 32'h0000_FFFF, "TRACKER_TIMEOUT after the core reset");

    progress("first configuration read after the core reset");
    env.wait_completion(env.agents[0], request, 20000, completion);
    check_no_replay(0, replays_before, "the first configuration read after the core reset");
    if (completion == null || completion.status != 0)
      env.fail("the first configuration read after the core reset got no successful completion");
    else if (pza_ref_model::byte_swap(completion.payload[0]) != expected)
      env.fail($sformatf(
               "bus numbers read %08x in the first access after the core reset, the model's reset value is %08x",
               pza_ref_model::byte_swap(
                   completion.payload[0]
               ),
               expected
               ));
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    traffic(100);
    env.drain(40000);
  endtask

  task run();
    bit up;
    bit [31:0] value;
    bit slave_error;
    bit [31:0] active_bits = 0;

    for (int p = 0; p < 9; p++) if (env.model.active(p)) active_bits[16+p] = 1;
    begin_case("APB registers after reset, and an unmapped address");
    check_register(ID, 32'h505A_0100, "ID");
    check_register(STRAP, active_bits | 32'(env.lane_mode), "STRAP");
    check_register(TRACKER_TIMEOUT, 32'h0000_FFFF, "TRACKER_TIMEOUT");
    check_register(P2P_MASK + 12'd4, 32'h0000_01FF, "P2P_MASK[1]");
    apb.read(UNMAPPED, value, slave_error);
    if (!slave_error || value != 0)
      env.fail($sformatf("unmapped read gives %08x without PSLVERR", value));
    apb.write(TRACKER_TIMEOUT, 32'h0000_1234, slave_error);
    check_register(TRACKER_TIMEOUT, 32'h0000_1234, "TRACKER_TIMEOUT after a write");

    begin_case("bring-up and enumeration");
    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    apb_reset_alone();
    link_down_alone();
    port_reset_alone("Secondary Bus Reset", 12'h03C, 32'h0040_0000, 4'b1100);
    port_reset_alone("Link Disable", 12'h058, 32'h0000_0010, 4'b0011);
    upstream_secondary_reset_alone();
    upstream_reset_alone(1);
    upstream_reset_alone(0);
    core_reset_alone();
  endtask
endclass
