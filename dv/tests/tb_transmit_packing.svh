// Transmit packing of waiting TLPs

// Beats per TLP are the beats that carry TLP DWs at port 1's partner, divided by the batch size.
// The limit is the wire figure of the interface's Transmit table, 2% above it, plus one beat at
// the edge of the batch.
class tb_transmit_packing extends pza_test_base;
  localparam int EGRESS = 1;
  localparam int BATCH = 48;
  localparam real TOLERANCE = 0.02;
  int sizes[$] = '{16, 64};
  int batch_index;

  // Run a single payload size in DWs instead, with +packing_dws=N
  function new(pza_env test_env, pza_apb test_apb);
    int dws;
    super.new("tb_transmit_packing", test_env, test_apb);
    if ($value$plusargs("packing_dws=%d", dws)) sizes = '{dws};
  endfunction

  // Wire beats per back-to-back write with a 4-DW header
  function real wire_beats(int dws, int width_dw);
    real framed = real'(1 + 4 + dws + 1);
    real beats = framed / real'(width_dw);
    return beats < 1.0 ? 1.0 : beats;
  endfunction

  function bit [63:0] batch_address(int index);
    return port_prefetch_base(EGRESS) + 64'(512 * (index % 4096));
  endfunction

  // Send one batch and wait for the partner to receive every write
  task send_batch(int dws, output bit done);
    int received_before = env.partners[EGRESS].tlps_received;
    int waited = 0;
    for (int i = 0; i < BATCH; i++) begin
      while (env.partners[0].tx_queue.size() > 16) env.wait_cycles(1);
      void'(env.agents[0].write(batch_address(batch_index++), dws));
    end
    while (env.partners[EGRESS].tlps_received - received_before < BATCH && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    done = env.partners[EGRESS].tlps_received - received_before >= BATCH;
  endtask

  // Compare the beats one batch took with the wire figure
  function void check_beats(string what, int dws, longint beats);
    int  width_dw = env.partners[EGRESS].width_dw;
    real measured = real'(beats) / real'(BATCH);
    real wire_figure = wire_beats(dws, width_dw);
    real limit = wire_figure * (1.0 + TOLERANCE) + 1.0 / real'(BATCH);
    progress($sformatf(
             "%s, %0d-byte writes: %0.3f beats per TLP, wire %0.3f, limit %0.3f",
             what,
             4 * dws,
             measured,
             wire_figure,
             limit
             ));
    // Report the share of the wire figure that the batch reached, so the rate stands apart from
    // the traffic checks
    env.check_rate("wire_share", $sformatf("%s %0d-byte writes at x%0d", what, 4 * dws, width_dw / 2
                   ), wire_figure / measured, wire_figure / limit);
  endfunction

  // Store a batch while the partner holds its posted credits, then return them at once
  task stored_batch(int dws);
    bit done;
    int held_goal;
    int received_before;
    int waited = 0;
    progress($sformatf(
             "port %0d holds its posted credits, %0d %0d-byte writes are stored for it",
             EGRESS,
             BATCH,
             4 * dws
             ));
    env.partners[EGRESS].hold_release[FC_P] = 1;
    held_goal = int'(env.partners[EGRESS].held_hdr[FC_P]) + BATCH;
    send_batch(dws, done);
    if (!done) begin
      env.fail("the writes that use up the posted credits never arrived");
      return;
    end
    while (env.partners[EGRESS].held_hdr[FC_P] < held_goal && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[EGRESS].held_hdr[FC_P] < held_goal) begin
      env.fail("the partner did not hold the posted credits of the first batch");
      return;
    end

    // Queue the measured batch behind the used-up credits
    received_before = env.partners[EGRESS].tlps_received;
    for (int i = 0; i < BATCH; i++) begin
      while (env.partners[0].tx_queue.size() > 16) env.wait_cycles(1);
      void'(env.agents[0].write(batch_address(batch_index++), dws));
    end
    while (env.partners[0].tx_queue.size() > 0) env.wait_cycles(1);
    env.wait_cycles(1000);
    if (env.partners[EGRESS].tlps_received != received_before)
      env.fail("a write passed the used-up posted credits");

    // Return every credit in one UpdateFC and count the beats of the batch
    begin
      waited = 0;
      env.partners[EGRESS].tlp_beats = 0;
      env.partners[EGRESS].beat_slots = 0;
      env.partners[EGRESS].measuring = 1;
      env.partners[EGRESS].hold_release[FC_P] = 0;
      while (env.partners[EGRESS].tlps_received - received_before < BATCH && waited < 40000) begin
        env.wait_cycles(1);
        waited++;
      end
      env.partners[EGRESS].measuring = 0;
      if (env.partners[EGRESS].tlps_received - received_before < BATCH) begin
        env.fail("the stored batch never arrived whole");
        return;
      end
    end
    check_beats("stored", dws, env.partners[EGRESS].tlp_beats);
    env.drain(20000);
  endtask

  // Stream a batch from the root straight through to a narrower egress
  task streamed_batch(int dws);
    bit done;
    progress($sformatf("the root streams %0d %0d-byte writes to port %0d", BATCH, 4 * dws, EGRESS));
    env.partners[EGRESS].tlp_beats  = 0;
    env.partners[EGRESS].beat_slots = 0;
    env.partners[EGRESS].measuring  = 1;
    send_batch(dws, done);
    env.partners[EGRESS].measuring = 0;
    if (!done) begin
      env.fail("the streamed batch never arrived whole");
      return;
    end
    check_beats("streamed", dws, env.partners[EGRESS].tlp_beats);
    env.drain(20000);
  endtask

  task run();
    bit up;
    progress($sformatf(
             "port %0d advertises posted credits for %0d writes of 256 bytes", EGRESS, BATCH));
    foreach (sizes[i])
      if (sizes[i] < 1 || sizes[i] > 64) begin
        env.fail($sformatf("payload of %0d DWs is outside this test's credits", sizes[i]));
        return;
      end
    env.partners[EGRESS].adv_hdr[FC_P]  = BATCH;
    env.partners[EGRESS].adv_data[FC_P] = BATCH * 16;
    set_ack_delay(0, 0);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p < 9; p++) begin
      if (!env.model.active(p)) continue;
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
      env.agents[p].max_payload = 512;
    end
    env.drain(20000);

    foreach (sizes[i]) stored_batch(sizes[i]);
    if (env.partners[EGRESS].width_dw < env.partners[0].width_dw)
      foreach (sizes[i]) streamed_batch(sizes[i]);
  endtask
endclass
