// Containment of one downstream port under load

class tb_containment extends pza_test_base;
  localparam bit [11:0] CONTAIN_TRIGGER = 12'h008;
  localparam bit [11:0] CONTAIN_RELEASE = 12'h00C;
  localparam bit [11:0] IRQ_STATUS = 12'h014;
  localparam bit [11:0] CONTAIN_STATUS = 12'h080;
  int victim = 2;
  bit stop_traffic;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_containment", test_env, test_apb);
  endfunction

  // Keep every other port busy until told to stop
  task background();
    int i = 0;
    while (!stop_traffic) begin
      int source = $urandom_range(1) ? 0 : 1;
      while (env.partners[source].tx_queue.size() > 8 || !env.agents[source].tags_free())
      env.wait_cycles(1);
      if (source == 0) begin
        int target = 1 + $urandom_range(env.model.num_active() - 2);
        if ($urandom_range(1))
          void'(env.agents[0].write(port_memory_base(target) + 64'(64 * (i % 4000)), 16));
        else void'(env.agents[0].read(port_memory_base(target) + 64'(64 * (i % 4000)), 16));
      end else void'(env.agents[1].write(64'h1000_0000 + 64'(64 * i), 16));
      i++;
    end
  endtask

  task run();
    bit up;
    bit [31:0] value;
    bit slave_error;
    longint trigger_cycle;
    int waited;

    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress($sformatf(
             "reads to port %0d held unanswered, then containment by software under load", victim));
    env.agents[victim].hold_answers = 1;
    fork
      background();
      begin
        env.wait_cycles(2000);
        trigger_cycle = env.cycle;
        env.scoreboard.port_down(victim, '{});
        apb.write(CONTAIN_TRIGGER, 32'(1) << victim, slave_error);
        if (slave_error) env.fail("CONTAIN_TRIGGER write ended with PSLVERR");
        waited = 0;
        do begin
          apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
          waited++;
        end while (!value[3] && env.cycle - trigger_cycle < 8000);
        progress($sformatf("CONTAIN_STATUS %08x after %0d cycles", value, env.cycle - trigger_cycle
                 ));
        if (value[0] != 1 || value[2:1] != 2'd3)
          env.fail($sformatf("CONTAIN_STATUS %08x, expected triggered by software", value));
        if (!value[3] || env.cycle - trigger_cycle > 4000)
          env.fail($sformatf("port %0d not quiet within 4,000 cycles of the trigger", victim));
        apb.read(IRQ_STATUS, value, slave_error);
        if (!value[victim])
          env.fail($sformatf("IRQ_STATUS %08x lacks the containment of port %0d", value, victim));
        env.wait_cycles(1000);
        stop_traffic = 1;
      end
    join
    env.drain(40000);

    progress("release containment; the port must come back and carry traffic");
    env.agents[victim].hold_answers = 0;
    apb.write(CONTAIN_RELEASE, 32'(1) << victim, slave_error);
    env.wait_cycles(300);
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(victim);
    apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
    if (value[0]) env.fail($sformatf("CONTAIN_STATUS %08x after release", value));
    for (int i = 0; i < 50; i++) begin
      void'(env.agents[0].write(port_memory_base(victim) + 64'h80000 + 64'(64 * i), 16));
      void'(env.agents[0].read(port_memory_base(victim) + 64'h80000 + 64'(64 * i), 16));
    end
    env.drain(40000);
  endtask
endclass
