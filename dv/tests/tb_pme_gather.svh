// PME_TO_Ack gather with empty slots and ports going down

class tb_pme_gather extends pza_test_base;
  localparam int COPY_LIMIT = 5000;
  localparam int ACK_LIMIT = 2000;
  localparam int SILENT_CYCLES = 400;
  pza_pme_gather gather = new();
  int last;
  int acks_due;
  int acks_checked;
  int turn_offs;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_pme_gather", test_env, test_apb);
  endfunction

  // Number each PME_Turn_Off by its tag, so two of them never share a scoreboard key
  function pza_tlp turn_off();
    pza_tlp tlp = pza_tlp::message(3'b011, 8'h19, root_id, '{});
    tlp.tag = 10'(++turn_offs);
    return tlp;
  endfunction

  function int acks_seen();
    int count = 0;
    foreach (env.agents[0].messages[i]) if (env.agents[0].messages[i].msg_code == 8'h1B) count++;
    return count;
  endfunction

  // Expect the upstream PME_TO_Ack when the gather model answers
  function void model_answers(bit due);
    if (!due) return;
    acks_due++;
    env.scoreboard.expect_switch_message(0, pza_tlp::message(
                                         3'b101, 8'h1B, env.model.bridge_id(0), '{}));
  endfunction

  // Send PME_Turn_Off from the root; the gather set is every port whose link is DL_Active
  task send_turn_off(output bit [8:0] copied);
    copied = 0;
    for (int p = 1; p <= last; p++) if (env.partners[p].active()) copied[p] = 1;
    progress($sformatf("PME_Turn_Off from the root, copies expected on ports %09b", copied));
    env.partners[0].send(turn_off());
    model_answers(gather.turn_off(copied));
  endtask

  // Wait until every port of the set has received its copy
  task wait_copies(bit [8:0] ports);
    for (int p = 1; p <= last; p++) begin
      int waited = 0;
      bit seen = 0;
      if (!ports[p]) continue;
      while (!seen && waited < COPY_LIMIT) begin
        foreach (env.agents[p].messages[i])
        if (env.agents[p].messages[i].msg_code == 8'h19) seen = 1;
        if (!seen) begin
          env.wait_cycles(1);
          waited++;
        end
      end
      if (!seen)
        env.fail($sformatf("port %0d never received PME_Turn_Off within %0d cycles", p, COPY_LIMIT
                 ));
      env.agents[p].messages.delete();
    end
  endtask

  task answer(int p);
    env.partners[p].send(pza_tlp::message(3'b101, 8'h1B, env.agents[p].id, '{}));
    model_answers(gather.ack_from(p));
  endtask

  // No upstream PME_TO_Ack may come while the model still waits
  task expect_silence(string after);
    env.wait_cycles(SILENT_CYCLES);
    if (acks_seen() != acks_due)
      env.fail($sformatf(
               "the root received %0d PME_TO_Ack after %s, the gather model answers %0d",
               acks_seen(),
               after,
               acks_due
               ));
  endtask

  task expect_ack(string after);
    int waited = 0;
    if (acks_due == acks_checked)
      env.fail($sformatf("the gather model gives no answer after %s", after));
    acks_checked = acks_due;
    while (acks_seen() < acks_due && waited < ACK_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    progress($sformatf(
             "%0d PME_TO_Ack at the root %0d cycles after %s, the gather model answers %0d",
             acks_seen(),
             waited,
             after,
             acks_due
             ));
    if (acks_seen() < acks_due)
      env.fail($sformatf(
               "no PME_TO_Ack reached the root within %0d cycles after %s", ACK_LIMIT, after));
    expect_silence($sformatf("the answer to %s", after));
  endtask

  task take_down(int p, bit empty_slot);
    if (empty_slot) env.hp_presence[p-1] = 0;
    env.hold_link_down[p] = 1;
    model_answers(gather.port_down(p));
  endtask

  task bring_back(int p);
    env.hp_presence[p-1]  = 1;
    env.hold_link_down[p] = 0;
  endtask

  task settle_all();
    env.wait_link_active(20000);
    env.wait_cycles(300);
    for (int p = 1; p <= last; p++) env.port_settled(p);
    env.drain(20000);
  endtask

  task run();
    bit up;
    bit [8:0] copied;
    bit [8:0] expected_set;
    int count;

    last = env.model.num_active() - 1;
    begin_case("bring-up and enumeration");
    set_partner_credits(4, 16, 2, 16);
    set_ack_delay(0, 20);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("gather with every slot filled");
    send_turn_off(copied);
    wait_copies(copied);
    for (int p = 1; p < last; p++) answer(p);
    expect_silence($sformatf("every port but %0d answered", last));
    answer(last);
    expect_ack("the last port answered");
    env.drain(20000);

    begin_case($sformatf("gather with the slot of port %0d empty", last));
    take_down(last, 1);
    env.wait_cycles(200);
    send_turn_off(copied);
    expected_set = 0;
    for (int p = 1; p < last; p++) expected_set[p] = 1;
    if (copied != expected_set)
      env.fail($sformatf("copies expected on %09b, the links up are %09b", expected_set, copied));
    wait_copies(copied);
    for (int p = 1; p < last - 1; p++) answer(p);
    expect_silence($sformatf("every port but %0d and the empty slot answered", last - 1));
    answer(last - 1);
    expect_ack("every port with a link answered");
    env.drain(20000);

    begin_case($sformatf("PME_TO_Ack from port %0d, filled after the PME_Turn_Off, is dropped", last
               ));
    send_turn_off(copied);
    wait_copies(copied);
    for (int p = 1; p < last - 1; p++) answer(p);
    bring_back(last);
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(last);
    answer(last);
    expect_silence($sformatf("port %0d, outside the set, answered", last));
    answer(last - 1);
    expect_ack($sformatf("port %0d, the last of the set, answered", last - 1));
    env.drain(20000);

    begin_case($sformatf("port %0d goes down during the gather and leaves the set", last));
    send_turn_off(copied);
    wait_copies(copied);
    for (int p = 1; p < last; p++) answer(p);
    expect_silence($sformatf("every port but %0d answered", last));
    take_down(last, 0);
    expect_ack($sformatf("port %0d went down", last));
    bring_back(last);
    settle_all();

    begin_case("no port takes a copy: every downstream link is down");
    for (int p = 1; p <= last; p++) take_down(p, p == last);
    env.wait_cycles(200);
    send_turn_off(copied);
    if (copied != 0) env.fail($sformatf("links still up on %09b", copied));
    expect_ack("PME_Turn_Off reached a switch with every downstream link down");
    for (int p = 1; p <= last; p++) bring_back(p);
    settle_all();

    begin_case("a second PME_Turn_Off during the gather; one PME_TO_Ack answers both");
    send_turn_off(copied);
    wait_copies(copied);
    for (int p = 1; p <= last / 2; p++) answer(p);

    // Let the switch take these answers before the second PME_Turn_Off, which would otherwise race them
    expect_silence($sformatf("ports 1 to %0d answered the first PME_Turn_Off", last / 2));
    send_turn_off(copied);
    wait_copies(copied);
    for (int p = last / 2 + 1; p <= last; p++) answer(p);
    expect_silence($sformatf("ports 1 to %0d answered only the first PME_Turn_Off", last / 2));
    for (int p = 1; p <= last / 2; p++) answer(p);
    expect_ack($sformatf("ports 1 to %0d answered the second PME_Turn_Off", last / 2));
    for (int p = 1; p <= last; p++) answer(p);
    expect_silence("every port answered once more after the gather ended");
    env.drain(20000);

    begin_case("writes to every port after the gathers");
    for (int p = 1; p <= last; p++) void'(env.agents[0].write(port_memory_base(p) + 64'h30000, 16));
    env.drain(20000);
    count = acks_seen();
    progress($sformatf("%0d PME_TO_Ack at the root, %0d from the gather model", count, acks_due));
    if (count != acks_due || acks_due != 6)
      env.fail($sformatf(
               "the root received %0d PME_TO_Ack over six gathers, the gather model answers %0d",
               count,
               acks_due
               ));
  endtask
endclass
