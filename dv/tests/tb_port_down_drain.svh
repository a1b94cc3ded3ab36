// Writes drained from a down port at link rate

// Port 1 offers 256-byte writes at 95% of its link rate, alternating between the down port (port
// 2) and a third port that stays up (port 3, or the root at the x16 strap), and then to the down
// port alone. Writes to the down port are dropped by the switch, and the link of port 1 must keep
// accepting them as fast as they are offered while the third port gets its half. With
// +granule_offset the alternating phase runs again after one 4-byte write, so in one of the two
// phases every 256-byte write starts inside a group row and spans three of them.
class tb_port_down_drain extends pza_test_base;
  localparam int SOURCE = 1;
  localparam int DOWN_PORT = 2;
  localparam int WRITE_DWS = 64;
  int third;
  int warmup_cycles = 2000;
  int measure_cycles = 8000;
  real offered = 0.95;
  real floor_share = 0.97;  // of the offered rate, for the edges of the window
  bit feeding;
  bit only_down;  // every write goes to the down port
  bit granule_offset = $test$plusargs("granule_offset");
  bit short_write_due;
  int writes_sent;
  longint address_index[9];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_port_down_drain", test_env, test_apb);
    void'($value$plusargs("measure_cycles=%d", measure_cycles));
  endfunction

  function bit [63:0] next_address(int target);
    bit [63:0] base = target == 0 ? 64'h1000_0000 : port_memory_base(target);
    address_index[target]++;
    return base + 64'(256 * (address_index[target] % 4096));
  endfunction

  // Offered TLPs per cycle: 95% of the DW slots of the PHY, each write taking its DWs plus the
  // sequence DW and LCRC
  function real offered_rate();
    return offered * env.partners[SOURCE].width_dw * 12.0 / 13.0 / real'(3 + WRITE_DWS + 2);
  endfunction

  // Queue writes at the offered rate, alternating between the down port and the third port
  task source_stream();
    real tokens = 0;
    while (feeding) begin
      env.wait_cycles(1);
      tokens += offered_rate();
      while (tokens >= 1.0 && env.partners[SOURCE].tx_queue.size() < 4) begin
        int target;

        // Shift the granules of every later write by one with a single 4-byte write
        if (short_write_due) begin
          void'(env.agents[SOURCE].write(next_address(third), 1));
          short_write_due = 0;
        end
        target = only_down || writes_sent % 2 == 0 ? DOWN_PORT : third;
        void'(env.agents[SOURCE].write(next_address(target), WRITE_DWS));
        writes_sent++;
        tokens -= 1.0;
      end
      if (tokens > 4.0) tokens = 4.0;
    end
  endtask

  // Measure TLPs taken from the source's link and writes delivered at the third port
  task measure(string label, output real accepted_share, output real third_share);
    pza_link_partner link = env.partners[SOURCE];
    int sent_before = link.tlps_sent;
    int third_before = env.agents[third].writes_received;
    real accepted_rate, third_rate;

    env.wait_cycles(measure_cycles);
    accepted_rate = real'(link.tlps_sent - sent_before) / real'(measure_cycles);
    third_rate = real'(env.agents[third].writes_received - third_before) / real'(measure_cycles);
    accepted_share = accepted_rate / offered_rate();
    third_share = third_rate / (offered_rate() / 2.0);
    progress($sformatf(
             "%s: port %0d link took %0.4f TLPs a cycle, %0.1f%% of the %0.4f offered; port %0d got %0.4f writes a cycle, %0.1f%% of its half",
             label,
             SOURCE,
             accepted_rate,
             100.0 * accepted_share,
             offered_rate(),
             third,
             third_rate,
             100.0 * third_share
             ));
  endtask

  function void check_shares(real accepted_share, real third_share);
    if (accepted_share < floor_share)
      env.fail($sformatf(
               "port %0d drains writes to the down port at %0.1f%% of the offered rate, below %0.0f%%",
               SOURCE,
               100.0 * accepted_share,
               100.0 * floor_share
               ));
    if (third_share < floor_share)
      env.fail($sformatf(
               "port %0d gets %0.1f%% of its share of the writes while port %0d is down, below %0.0f%%",
               third,
               100.0 * third_share,
               DOWN_PORT,
               100.0 * floor_share
               ));
  endfunction

  task run();
    bit up;
    int waited;
    real accepted_share, third_share;

    third = env.model.num_active() > 3 ? 3 : 0;
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 256 bytes on every bridge");
    for (int p = 0; p < env.model.num_active(); p++)
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0830);
    env.drain(20000);
    env.agents[SOURCE].max_payload = 256;

    begin_case($sformatf(
               "port %0d writes to port %0d and port %0d with both up", SOURCE, DOWN_PORT, third));
    feeding = 1;
    fork
      source_stream();
    join_none
    // Report the rate with both ports up for comparison only, because the forwarding rate of an
    // ingress is checked by the throughput tests
    env.wait_cycles(warmup_cycles);
    measure("both up", accepted_share, third_share);

    begin_case($sformatf("port %0d down, port %0d keeps writing to it", DOWN_PORT, SOURCE));
    env.hold_link_down[DOWN_PORT] = 1;
    waited = 0;
    while (env.partners[DOWN_PORT].link_up && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end

    // Expect writes to the port dropped once its down state has had time to reach the ingress
    env.wait_cycles(100);
    env.model.port_down[DOWN_PORT] = 1;
    env.wait_cycles(warmup_cycles);
    measure("port down", accepted_share, third_share);
    check_shares(accepted_share, third_share);

    // Repeat with every write one granule further on
    if (granule_offset) begin
      begin_case($sformatf(
                 "port %0d down, writes from port %0d shifted by one granule", DOWN_PORT, SOURCE));
      short_write_due = 1;
      env.wait_cycles(warmup_cycles);
      measure("port down, shifted", accepted_share, third_share);
      check_shares(accepted_share, third_share);
    end

    begin_case($sformatf("port %0d down, every write from port %0d goes to it", DOWN_PORT, SOURCE));
    only_down = 1;
    env.wait_cycles(warmup_cycles);
    measure("only the down port", accepted_share, third_share);
    if (accepted_share < floor_share)
      env.fail($sformatf(
               "port %0d drains writes that all go to the down port at %0.1f%% of the offered rate, below %0.0f%%",
               SOURCE,
               100.0 * accepted_share,
               100.0 * floor_share
               ));
    progress($sformatf("%0d writes dropped by the model so far", env.scoreboard.dropped));
    if (env.scoreboard.dropped == 0) env.fail("no write to the down port was expected dropped");

    begin_case($sformatf("stream stops, port %0d comes back", DOWN_PORT));
    feeding = 0;
    env.wait_cycles(4);
    env.drain(40000);
    env.model.port_down[DOWN_PORT] = 0;
    env.hold_link_down[DOWN_PORT]  = 0;
    env.wait_cycles(200);
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(DOWN_PORT);

    begin_case($sformatf("writes to port %0d after it is back", DOWN_PORT));
    for (int i = 0; i < 16; i++)
      void'(env.agents[SOURCE].write(next_address(DOWN_PORT), WRITE_DWS));
    env.drain(20000);
  endtask
endclass
