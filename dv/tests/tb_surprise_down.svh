// Surprise down in the middle of a cut-through TLP

class tb_surprise_down extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_surprise_down", test_env, test_apb);
  endfunction

  task run();
    bit up;
    int nullified_before;

    set_partner_credits(0, 0, 0, 0);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on port 1 and the upstream bridge");
    config_write(1, bridge_target(1), 12'h050, 32'h0000_0850);
    config_write(0, bridge_target(0), 12'h050, 32'h0000_0850);
    env.drain(20000);

    for (int round = 0; round < 3; round++) begin
      progress($sformatf(
               "round %0d: 512-byte writes from port 1 to the root, link lost inside one", round));
      nullified_before = env.partners[0].nullified_received;
      for (int i = 0; i < 6; i++)
      void'(env.agents[1].write(64'h1000_0000 + 64'h1000 * (8 * round + i), 128));
      env.wait_cycles(20 + 7 * round);
      env.partners[1].drop_link_after_dws = 40 + 20 * round;
      env.wait_cycles(400);
      progress(
          $sformatf(
          "the root saw %0d nullified TLPs", env.partners[0].nullified_received - nullified_before
          ));
      env.wait_link_active(20000);
      env.wait_cycles(300);
      env.port_settled(1);
      env.drain(20000);
    end

    progress("traffic through port 1 after the link is back");
    for (int i = 0; i < 20; i++) begin
      void'(env.agents[1].write(64'h2000_0000 + 64'(512 * i), 128));
      void'(env.agents[0].write(port_memory_base(1) + 64'(64 * i), 16));
    end
    env.drain(40000);
  endtask
endclass
