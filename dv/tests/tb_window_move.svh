// Memory window moved while matching TLPs are queued

class tb_window_move extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_window_move", test_env, test_apb);
  endfunction

  task run();
    bit up;
    bit [63:0] old_base = port_memory_base(1);
    bit [63:0] new_base = port_memory_base(8) + 64'h0100_0000;

    set_partner_credits(4, 16, 2, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress("port 1 holds its credits while writes and reads to its window queue in the switch");
    env.partners[1].hold_release = '{1, 1, 1};
    for (int i = 0; i < 24; i++) begin
      void'(env.agents[0].write(old_base + 64'(64 * i), 16));
      if (i % 4 == 0) void'(env.agents[0].read(old_base + 64'(64 * i), 4));
    end
    env.wait_cycles(500);
    progress($sformatf(
             "%0d of 24 writes reached port 1 before the move", env.agents[1].writes_received));
    if (env.agents[1].writes_received >= 24)
      env.fail("no write to port 1's window was still queued when the window moved");

    progress("port 1's window moves away and port 2's window takes over the old range");
    config_write(1, bridge_target(1), 12'h020, {
                 new_base[31:20] + 12'h00F, 4'h0, new_base[31:20], 4'h0});
    config_write(1, bridge_target(2), 12'h020, {
                 old_base[31:20] + 12'h00F, 4'h0, old_base[31:20], 4'h0});
    for (int i = 0; i < 24; i++) begin
      void'(env.agents[0].write(old_base + 64'h1000 + 64'(64 * i), 16));
      if (i % 4 == 0) void'(env.agents[0].read(old_base + 64'h1000 + 64'(64 * i), 4));
      void'(env.agents[0].write(new_base + 64'(64 * i), 16));
    end
    env.wait_cycles(2000);

    progress("port 1 returns its credits; queued TLPs keep the route they were given");
    env.partners[1].hold_release = '{0, 0, 0};
    env.drain(40000);
  endtask
endclass
