// Broadcast followed by posted writes, and the PME_TO_Ack gather

class tb_broadcast extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_broadcast", test_env, test_apb);
  endfunction

  function pza_tlp turn_off();
    return pza_tlp::message(3'b011, 8'h19, root_id, '{});
  endfunction

  function pza_tlp to_ack(int p);
    return pza_tlp::message(3'b101, 8'h1B, env.agents[p].id, '{});
  endfunction

  // Wait until every listed port has received PME_Turn_Off, then answer from each
  task answer_turn_off(bit [8:0] ports);
    for (int p = 1; p < 9; p++) begin
      int waited = 0;
      bit seen = 0;
      if (!ports[p]) continue;
      while (waited < 5000) begin
        foreach (env.agents[p].messages[i])
        if (env.agents[p].messages[i].msg_code == 8'h19) seen = 1;
        if (seen) break;
        env.wait_cycles(1);
        waited++;
      end
      if (!seen) env.fail($sformatf("port %0d never received PME_Turn_Off", p));
      env.agents[p].messages.delete();
      env.partners[p].send(to_ack(p));
    end
  endtask

  task run();
    bit up;
    int last = env.model.num_active() - 1;
    bit [8:0] ports = 0;
    pza_tlp expected_ack;

    set_partner_credits(4, 16, 2, 16);
    set_ack_delay(0, 20);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);
    for (int p = 1; p <= last; p++) ports[p] = 1;
    expected_ack = pza_tlp::message(3'b101, 8'h1B, env.model.bridge_id(0), '{});

    progress("PME_Turn_Off between posted writes to every downstream port");
    for (int round = 0; round < 4; round++) begin
      for (int p = 1; p <= last; p++)
      void'(env.agents[0].write(port_memory_base(p) + 64'(256 * round), 16));
      env.partners[0].send(turn_off());
      for (int i = 0; i < 3; i++)
      for (int p = 1; p <= last; p++)
      void'(env.agents[0].write(port_memory_base(p) + 64'h10000 + 64'(64 * (4 * i + round)), 16));
      env.scoreboard.expect_switch_message(0, expected_ack);
      answer_turn_off(ports);
      env.drain(20000);
    end

    progress("PME_Turn_Off with the last port's link down; the gather must not wait for it");
    env.hold_link_down[last] = 1;
    env.wait_cycles(200);
    env.partners[0].send(turn_off());
    for (int p = 1; p <= last; p++) void'(env.agents[0].write(port_memory_base(p) + 64'h20000, 16));
    ports[last] = 0;
    env.scoreboard.expect_switch_message(0, expected_ack);
    answer_turn_off(ports);
    env.drain(20000);
    env.hold_link_down[last] = 0;
    env.wait_cycles(200);
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(last);

    progress("writes to every port after the link is back");
    for (int p = 1; p <= last; p++) void'(env.agents[0].write(port_memory_base(p) + 64'h30000, 16));
    env.drain(20000);
  endtask
endclass
