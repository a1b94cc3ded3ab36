// Containment of a port whose link stays up

class tb_contain_link_up extends tb_containment;
  localparam int NEVER = 1 << 30;

  function new(pza_env test_env, pza_apb test_apb);
    super.new(test_env, test_apb, "tb_contain_link_up");
  endfunction

  // Root reads to the victim that still wait for their answer
  function int victim_reads_pending();
    int count = 0;
    foreach (victim_requests[i])
    if (env.agents[0].outstanding.exists(
            int'(victim_requests[i].tag)
        ) && env.agents[0].outstanding[int'(victim_requests[i].tag)] == victim_requests[i])
      count++;
    return count;
  endfunction

  function void check_status(bit [31:0] value, bit slave_error, bit [31:0] expected, string when);
    if (slave_error || value[2:0] != expected[2:0])
      env.fail($sformatf(
               "CONTAIN_STATUS[%0d] reads %08x (PSLVERR %0d) %s, expected TRIGGERED %0d CAUSE %0d",
               victim,
               value,
               slave_error,
               when,
               expected[0],
               expected[2:1]
               ));
  endfunction

  // Contain the victim by software while every other port offers 95% of its link
  task contain_phase();
    bit [31:0] value;
    bit slave_error;
    longint trigger_cycle, quiet_cycle = -1, answer_cycle = -1;
    int drops_before = env.link_drops[victim];
    int pending_at_quiet = 0;
    int reads = 0;
    int last = env.model.num_active() - 1;
    pza_tlp tracked[$];

    begin_case($sformatf(
               "containment of port %0d by software under 95%% load, with its link kept up", victim
               ));
    env.phy_down_delay[victim] = NEVER;
    env.agents[victim].hold_answers = 1;
    for (int p = 0; p <= last; p++) begin
      automatic int port = p;
      if (p != victim)
        fork
          source(port);
        join_none
    end
    env.wait_cycles(warmup_cycles);

    // Before the trigger the port is neither contained nor quiet
    apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    check_status(value, slave_error, 0, "before the trigger");
    if (value[3]) env.fail("QUIET is set before the trigger");

    // Snapshot the reads the endpoint holds, then contain the port
    foreach (victim_requests[i])
      if (env.agents[0].outstanding.exists(
              int'(victim_requests[i].tag)
          ) && env.agents[0].outstanding[int'(victim_requests[i].tag)] == victim_requests[i])
        tracked.push_back(victim_requests[i]);
    progress($sformatf("%0d reads held at port %0d; triggering containment", tracked.size(), victim
             ));
    if (tracked.size() == 0) env.fail("no request was tracked at the victim when it was contained");
    trigger_cycle = env.cycle;
    env.scoreboard.port_down(victim, '{});
    apb.write(CONTAIN_TRIGGER, 32'(1) << victim, slave_error);
    if (slave_error) env.fail("CONTAIN_TRIGGER write ended with PSLVERR");

    // Poll until QUIET, noting the reads still unanswered when each access began
    fork
      while (env.cycle - trigger_cycle < 3 * QUIET_LIMIT) begin
        int pending = victim_reads_pending();
        apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
        reads++;
        check_status(value, slave_error, 32'h7, "while contained");
        if (value[3]) begin
          quiet_cycle = env.cycle;
          pending_at_quiet = pending;
          break;
        end
      end
      begin
        while (env.cycle - trigger_cycle < 3 * QUIET_LIMIT && unanswered(
            tracked
        ) > 0)
        env.wait_cycles(1);
        if (unanswered(tracked) == 0) answer_cycle = env.cycle;
      end
    join
    progress($sformatf(
             "QUIET after %s in %0d reads, %0d reads to port %0d unanswered as that read began; every tracked read answered after %s",
             quiet_cycle < 0 ? "never" : $sformatf(
                 "%0d cycles", quiet_cycle - trigger_cycle
             ),
             reads,
             pending_at_quiet,
             victim,
             answer_cycle < 0 ? "never" : $sformatf(
                 "%0d cycles", answer_cycle - trigger_cycle
             )
             ));

    if (quiet_cycle < 0 || quiet_cycle - trigger_cycle > QUIET_LIMIT)
      env.fail(
          $sformatf(
          "CONTAIN_STATUS[%0d].QUIET not set within %0d cycles of the trigger", victim, QUIET_LIMIT
          ));
    if (answer_cycle < 0 || answer_cycle - trigger_cycle > QUIET_LIMIT)
      env.fail($sformatf(
               "tracked reads of port %0d not all answered within %0d cycles of the trigger",
               victim,
               QUIET_LIMIT
               ));

    // The scenario needs the link up and link disable requested throughout
    if (env.link_drops[victim] != drops_before || !env.partners[victim].link_up)
      env.fail($sformatf("the link of port %0d dropped while contained", victim));
    if (!env.link_disable_requested[victim])
      env.fail($sformatf("containment of port %0d does not request link disable", victim));
  endtask

  // Release with the link still up. Port-down, and QUIET with it, holds until the link has
  // been down once, so that the partner's replay buffer is flushed with the session.
  task release_phase();
    bit [31:0] value;
    bit slave_error;

    stop = 1;
    env.wait_cycles(10);
    victim_tlps_uncertain(0);
    env.drain(40000);

    begin_case($sformatf("release of port %0d with its link still up", victim));
    env.agents[victim].held_answers.delete();
    env.agents[victim].hold_answers = 0;
    apb.write(CONTAIN_RELEASE, 32'(1) << victim, slave_error);
    if (slave_error) env.fail("CONTAIN_RELEASE write ended with PSLVERR");
    apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    progress($sformatf("CONTAIN_STATUS %08x in the first read after the release", value));
    check_status(value, slave_error, 0, "in the first read after the release");
    if (!value[3]) env.fail("QUIET fell at the release although the link never dropped");
    env.wait_cycles(500);
    apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    check_status(value, slave_error, 0, "500 cycles after the release");
    if (!value[3]) env.fail("QUIET fell after the release although the link never dropped");

    // Drop the link once; port-down and QUIET fall when it is back
    progress($sformatf("dropping the link of port %0d once", victim));
    env.phy_down_delay[victim] = 0;
    env.hold_link_down[victim] = 1;
    env.wait_cycles(100);
    env.hold_link_down[victim] = 0;
    env.wait_link_active(20000);
    env.wait_cycles(200);
    apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    progress($sformatf("CONTAIN_STATUS %08x after the link came back", value));
    check_status(value, slave_error, 0, "after the link came back");
    if (value[3]) env.fail("QUIET is still set after the link dropped and came back");
    env.port_settled(victim);

    begin_case($sformatf("port %0d carries traffic again", victim));
    for (int i = 0; i < 50; i++) begin
      void'(env.agents[0].write(port_memory_base(victim) + 64'h80000 + 64'(64 * i), 16));
      void'(env.agents[0].read(port_memory_base(victim) + 64'h80000 + 64'(64 * i), 16));
    end
    env.drain(40000);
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

    contain_phase();
    release_phase();
  endtask
endclass
