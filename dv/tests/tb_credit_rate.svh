// Receive credits against a root port with a 600 ns credit round trip

// Run at x16 with and without Scaled Flow Control (+scaled_fc). The root delays every UpdateFC it
// receives and every Ack it sends, so that its credit round trip through the switch is 600 ns
// (320 cycles). With Scaled Flow Control, 256-byte posted writes and then 256-byte completions from
// the root each reach 95% of the link rate, and when one class stops and the other starts, the new
// class reaches that rate within four round trips and keeps it. Without it, the switch never has
// more than 127 headers or 2,047 data credits outstanding, and nothing is lost.
class tb_credit_rate extends pza_test_base;
  int round_trip_target = 320;
  int ramp_windows = 4;
  int steady_windows = 8;
  real target = 0.95;
  bit scaled_expected;
  int traffic;  // 0 none, 1 posted writes, 2 completions
  longint write_index;
  longint read_index;
  longint max_outstanding_data[3];

  // Enough reads for a completion every 2.2 cycles over a 140-cycle read loop, and no more, so
  // completions stop within a round trip after the reads do
  int reads_in_flight = 64;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_credit_rate", test_env, test_apb);
    scaled_expected = $test$plusargs("scaled_fc");
  endfunction

  // Keep the root busy with writes to port 1, or port 1 busy reading root memory
  task feed();
    pza_link_partner root = env.partners[0];
    forever begin
      env.wait_cycles(1);
      if (traffic == 1)
        while (root.tx_queue.size() < 8) begin
          void'(env.agents[0].write(port_memory_base(1) + 64'(256 * (write_index % 256)), 64));
          write_index++;
        end
      if (traffic == 2)
        while (env.partners[1].tx_queue.size() < 4 && env.agents[1].outstanding.num() < reads_in_flight) begin
          void'(env.agents[1].read(64'h1000_0000 + 64'(256 * (read_index % 256)), 64));
          read_index++;
        end
      for (int c = 0; c < 3; c++)
      if (!root.tx_inf_data[c] && root.tx_limit_data[c] - root.tx_used_data[c] > max_outstanding_data[c])
        max_outstanding_data[c] = root.tx_limit_data[c] - root.tx_used_data[c];
    end
  endtask

  // Share of the root's transmit DWs that carried TLPs of one class over a window
  task measure_window(int fc_class, int cycles, output real share);
    pza_link_partner root = env.partners[0];
    longint slots_before = root.tx_beat_slots;
    longint dws_before = root.tx_tlp_dws[fc_class];
    env.wait_cycles(cycles);
    share = real'(root.tx_tlp_dws[fc_class] - dws_before) /
        real'((root.tx_beat_slots - slots_before) * root.width_dw);
  endtask

  // Start one class after the other has run at full rate, and time its ramp
  task switch_class(int new_traffic, string label);
    int  fc_class = new_traffic == 1 ? FC_P : FC_CPL;
    int  reached = -1;
    real share;
    traffic = new_traffic;
    for (int window = 0; window < ramp_windows + steady_windows; window++) begin
      measure_window(fc_class, round_trip_target, share);
      progress($sformatf("%s, round trip %0d: %0.1f%% of the link", label, window + 1, 100.0 * share
               ));
      if (reached < 0 && share >= target) reached = window;
      if (!scaled_expected) continue;
      if (reached < 0 && window >= ramp_windows - 1)
        env.check_rate("class_ramp", $sformatf("%s, round trip %0d", label, window + 1), share,
                       target);
      if (reached >= 0 && window > reached)
        env.check_rate("class_hold", $sformatf("%s, round trip %0d", label, window + 1), share,
                       target);
    end
  endtask

  task run();
    bit up;
    pza_link_partner root = env.partners[0];
    real share;
    int calibration;
    int delay;

    progress(
        scaled_expected ? "partners offer Scaled Flow Control" :
                 "partners without Scaled Flow Control");
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);

    // The root keeps one queue per class, so its writes pass completions that wait for credit
    root.pass_blocked = 1;
    bring_up(up);
    if (!up) return;
    if (root.scaled != scaled_expected) begin
      env.fail($sformatf(
               "Scaled Flow Control negotiated %0d, expected %0d", root.scaled, scaled_expected));
      return;
    end
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 256 bytes on the upstream bridge and port 1");
    config_write(0, bridge_target(0), 12'h050, 32'h0000_0830);
    config_write(1, bridge_target(1), 12'h050, 32'h0000_0830);
    env.drain(20000);
    env.agents[0].max_payload = 256;
    fork
      feed();
    join_none

    // Time the switch's own part of the round trip at light load
    progress("timing the switch's part of the credit round trip with 64 paced writes");
    root.tx_measuring = 1;
    for (int i = 0; i < 64; i++) begin
      void'(env.agents[0].write(port_memory_base(1) + 64'(256 * i), 64));
      env.wait_cycles(20);
    end
    env.drain(20000);
    root.tx_measuring = 0;
    if (root.round_trip_count[FC_P] == 0) begin
      env.fail("no posted credit came back from the switch");
      return;
    end
    calibration = int'(root.round_trip_sum[FC_P] / root.round_trip_count[FC_P]);
    delay = round_trip_target > calibration ? round_trip_target - calibration : 0;
    progress($sformatf(
             "switch returns credits in %0d cycles, the root adds %0d to every UpdateFC and Ack",
             calibration,
             delay
             ));
    root.fc_apply_delay = delay;
    root.ack_delay_min  = delay;
    root.ack_delay_max  = delay;
    for (int c = 0; c < 3; c++) begin
      root.round_trip_sum[c]   = 0;
      root.round_trip_count[c] = 0;
      root.round_trip_max[c]   = 0;
    end

    // Posted writes at full rate
    progress("256-byte posted writes from the root to port 1");
    root.tx_measuring = 1;
    traffic = 1;
    env.wait_cycles(ramp_windows * round_trip_target);
    measure_window(FC_P, steady_windows * round_trip_target, share);
    progress($sformatf(
             "posted writes: %0.1f%% of the link (target %0.0f%%)", 100.0 * share, 100.0 * target));
    if (scaled_expected) env.check_rate("posted_share", "posted writes", share, target);
    if (root.round_trip_count[FC_P] == 0) env.fail("no posted credit round trip was timed");
    else begin
      int mean = int'(root.round_trip_sum[FC_P] / root.round_trip_count[FC_P]);
      progress($sformatf(
               "posted credit round trip under load: mean %0d, max %0d cycles",
               mean,
               root.round_trip_max[FC_P]
               ));
      if (mean < round_trip_target * 9 / 10)
        env.fail($sformatf(
                 "the credit round trip is %0d cycles, not the %0d the case needs",
                 mean,
                 round_trip_target
                 ));
    end

    // Completions after writes, then writes after completions
    progress("writes stop; port 1 reads root memory, so the root sends 256-byte completions");
    switch_class(2, "completions after posted writes");
    progress("reads stop; the root writes again");
    switch_class(1, "posted writes after completions");
    traffic = 0;
    root.tx_measuring = 0;
    env.drain(40000);

    // Check the caps without scaling, and that they were reached
    for (int c = 0; c < 3; c += 2) begin
      progress($sformatf(
               "%s: at most %0d data credits outstanding at the root",
               fc_name(
                   fc_class_e'(c)
               ),
               max_outstanding_data[c]
               ));
      if (!scaled_expected && max_outstanding_data[c] > 2047)
        env.fail($sformatf(
                 "%0d %s data credits outstanding without Scaled Flow Control",
                 max_outstanding_data[c],
                 fc_name(
                     fc_class_e'(c)
                 )
                 ));
      if (!scaled_expected && max_outstanding_data[c] < 2047 - 16)
        env.fail($sformatf(
                 "%s data credits outstanding stay at %0d, the cap of 2,047 is never reached",
                 fc_name(
                     fc_class_e'(c)
                 ),
                 max_outstanding_data[c]
                 ));
    end
  endtask
endclass
