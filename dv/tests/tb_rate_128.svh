// 128-byte writes at 95% of an x16 link

// A write of 128 bytes with a 3-DW header is 37 DWs on the wire (sequence DW, header, payload and
// LCRC) on both links. Carrying 95% of the ingress link therefore needs TLP DWs in 95% of the
// egress DW slots, and so in at least 95% of its beat slots. The target leaves one point for the
// edges of the window: at least 94% of the egress beat slots carry TLP data, and the writes arrive
// at no less than 97% of the offered rate.
class tb_rate_128 extends pza_test_base;
  localparam int WRITE_DWS = 32;
  int source = 1;
  int target = 2;
  int warmup_cycles = 2000;
  int measure_cycles = 10000;
  real offered = 0.95;
  real beat_target = 0.94;
  real delivery_target = 0.97;
  bit feeding;
  int writes_sent;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_rate_128", test_env, test_apb);
    void'($value$plusargs("source=%d", source));
    void'($value$plusargs("target=%d", target));
    void'($value$plusargs("measure_cycles=%d", measure_cycles));
  endfunction

  function real offered_rate();
    return offered * env.partners[source].width_dw * 12.0 / 13.0 / real'(3 + WRITE_DWS + 2);
  endfunction

  // Queue writes at the offered rate
  task source_stream();
    real tokens = 0;
    while (feeding) begin
      env.wait_cycles(1);
      tokens += offered_rate();
      while (tokens >= 1.0 && env.partners[source].tx_queue.size() < 4) begin
        void'(env.agents[source].write(
            port_memory_base(target) + 64'(128 * (writes_sent % 8192)), WRITE_DWS
        ));
        writes_sent++;
        tokens -= 1.0;
      end
      if (tokens > 4.0) tokens = 4.0;
    end
  endtask

  task run();
    bit up;
    pza_link_partner ingress = env.partners[source];
    pza_link_partner egress = env.partners[target];
    int delivered_before;
    real source_share, beat_share, delivered_rate;

    if (source == target || !env.model.active(
            source
        ) || !env.model.active(
            target
        ) || target == 0) begin
      env.fail($sformatf(
               "port pair %0d to %0d is not a downstream target of this strap", source, target));
      return;
    end
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case($sformatf(
               "128-byte writes from port %0d to port %0d at %0.0f%% of the link",
               source,
               target,
               100.0 * offered
               ));
    feeding = 1;
    fork
      source_stream();
    join_none
    env.wait_cycles(warmup_cycles);

    // Measure both links over the window
    ingress.tx_measuring = 1;
    egress.measuring = 1;
    delivered_before = env.agents[target].writes_received;
    for (int chunk = 0; chunk < 4; chunk++) begin
      env.wait_cycles(measure_cycles / 4);
      progress($sformatf(
               "%0d%% of the window, %0d writes delivered",
               25 * (chunk + 1),
               env.agents[target].writes_received - delivered_before
               ));
    end
    ingress.tx_measuring = 0;
    egress.measuring = 0;
    delivered_rate = real'(env.agents[target].writes_received - delivered_before) /
        real'(measure_cycles);

    // Report the shares and check them against the targets
    source_share = real'(ingress.tx_tlp_dws[FC_P]) / real'(ingress.tx_beat_slots * ingress.width_dw);
    beat_share = egress.beat_slots == 0 ? 0.0 : real'(egress.tlp_beats) / real'(egress.beat_slots);
    progress($sformatf(
             "port %0d partner sent TLP DWs in %0.1f%% of its DW slots (%0.0f%% offered)",
             source,
             100.0 * source_share,
             100.0 * offered
             ));
    progress($sformatf(
             "port %0d: %0d of %0d beat slots carry TLP data, %0.1f%% (target %0.0f%%)",
             target,
             egress.tlp_beats,
             egress.beat_slots,
             100.0 * beat_share,
             100.0 * beat_target
             ));
    progress($sformatf(
             "%0.4f writes a cycle delivered, %0.1f%% of the %0.4f offered (target %0.0f%%)",
             delivered_rate,
             100.0 * delivered_rate / offered_rate(),
             offered_rate(),
             100.0 * delivery_target
             ));
    if (beat_share < beat_target)
      env.fail($sformatf(
               "port %0d carries TLP data in %0.1f%% of its beat slots, below %0.0f%%",
               target,
               100.0 * beat_share,
               100.0 * beat_target
               ));
    if (delivered_rate < delivery_target * offered_rate())
      env.fail($sformatf(
               "writes arrive at %0.1f%% of the offered rate, below %0.0f%%",
               100.0 * delivered_rate / offered_rate(),
               100.0 * delivery_target
               ));

    begin_case("stream stops, drain");
    feeding = 0;
    env.wait_cycles(4);
    env.drain(40000);
    progress($sformatf("%0d writes sent", writes_sent));
  endtask
endclass
