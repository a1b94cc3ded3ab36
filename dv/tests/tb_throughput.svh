// Throughput of all nine ports under uniform random writes

// Every ingress offers 256-byte writes at 95% of its link rate: the upstream port spreads them over the
// downstream ports, and each downstream port sends half upstream and half to the other downstream ports,
// so every egress is offered 95% of its own rate. The figure is, per egress, the transmit beats that carry
// TLP DWs over the beat slots the PHY offers (cycles with phy_tx_ready high), after a warm-up.
class tb_throughput extends pza_test_base;
  int measure_cycles = 200000;
  int warmup_cycles = 5000;
  real offered = 0.95;
  real target = 0.90;
  bit stop;
  longint address_index[9];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_throughput", test_env, test_apb);
    void'($value$plusargs("measure_cycles=%d", measure_cycles));
  endfunction

  function bit [63:0] next_address(int source, int target_port);
    address_index[source]++;
    if (target_port == 0)
      return 64'h1000_0000 + 64'(source) * 64'h0100_0000 + 64'(256 * (address_index[source] % 4096));
    return port_memory_base(
        target_port
    ) + 64'(source) * 64'h0010_0000 + 64'(256 * (address_index[source] % 4096));
  endfunction

  // Offer writes from one port at its share of the link rate
  task source(int p);
    real tokens = 0;
    int  last = env.model.num_active() - 1;
    real rate = offered * env.partners[p].width_dw * 12.0 / 13.0;
    while (!stop) begin
      env.wait_cycles(1);
      tokens += rate;
      while (tokens >= 69.0 && env.partners[p].tx_queue.size() < 4) begin
        int target_port;
        if (p == 0) target_port = 1 + $urandom_range(last - 1);
        else if ($urandom_range(1)) target_port = 0;
        else do target_port = 1 + $urandom_range(last - 1); while (target_port == p);
        void'(env.agents[p].write(next_address(p, target_port), 64));
        tokens -= 69.0;
      end
      if (tokens > 4 * 69.0) tokens = 4 * 69.0;
    end
  endtask

  task run();
    bit up;
    int last = env.model.num_active() - 1;
    bit failed = 0;

    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 256 bytes on every bridge");
    for (int p = 0; p <= last; p++) config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0830);
    env.drain(20000);

    progress($sformatf(
             "offering 95%% of every link, %0d cycles of warm-up and %0d measured",
             warmup_cycles,
             measure_cycles
             ));
    for (int p = 0; p <= last; p++) begin
      automatic int port = p;
      fork
        source(port);
      join_none
    end
    env.wait_cycles(warmup_cycles);
    for (int p = 0; p <= last; p++) env.partners[p].measuring = 1;
    for (int chunk = 0; chunk < 10; chunk++) begin
      env.wait_cycles(measure_cycles / 10);
      progress($sformatf(
               "%0d%% of the measurement done, %0d TLPs delivered",
               10 * (chunk + 1),
               env.scoreboard.delivered
               ));
    end
    for (int p = 0; p <= last; p++) env.partners[p].measuring = 0;
    stop = 1;

    for (int p = 0; p <= last; p++) begin
      real share = env.partners[p].beat_slots == 0 ? 0.0 :
          real'(env.partners[p].tlp_beats) / real'(env.partners[p].beat_slots);
      progress($sformatf(
               "egress %0d: %0d of %0d beat slots carry TLP data, %0.1f%% (target %0.0f%%)",
               p,
               env.partners[p].tlp_beats,
               env.partners[p].beat_slots,
               100.0 * share,
               100.0 * target
               ));
      if (share < target) failed = 1;
    end
    if (failed) env.fail("an egress stays below the throughput target");
    env.drain(100000);
  endtask
endclass
