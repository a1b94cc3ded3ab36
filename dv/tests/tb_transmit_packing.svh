// Transmit packing of waiting TLPs

// Beats per TLP are the beats that carry TLP DWs at the egress partner, divided by the batch size.
// The limit is the wire figure of the interface's Transmit table, with the DWs of the DLLPs sent
// to the partner in the batch, plus one beat at the edge of the batch and one DW per DLLP.
class tb_transmit_packing extends pza_test_base;
  localparam int BATCH = 48;
  localparam int ROW_DW = 32;
  localparam int MAX_PAYLOAD_DW = 128;
  localparam int DLLP_DW = 2;
  localparam int POSTED_HEADERS = 127;
  localparam int POSTED_DATA = 2047;
  localparam int STORE_SETTLE = 100;
  localparam bit [63:0] UPSTREAM_BASE = 64'h0000_0080_0000_0000;
  int sizes[$] = '{16, 64};
  int controls[$] = '{20, 46, 57, 58, 100, 121, 122, 128};
  bit sweep;
  bit every;
  int first_dws = 1;
  int last_dws = MAX_PAYLOAD_DW;
  bit run_stored = 1;
  bit run_streamed = 1;
  int egress = 1;
  int source = 0;
  int batch_index;
  string missed;

  // Run a single payload size in DWs with +packing_dws=N, with +packing_sweep every size whose
  // last DW starts an egress beat and the controls, or with +packing_every each size from
  // +packing_first to +packing_last (1 to 128 DWs). +packing_modes=stored or streamed runs one
  // of the two cases. +packing_port=N names the egress and +packing_source=N the port that sends,
  // the root by default and port 1 toward the root.
  function new(pza_env test_env, pza_apb test_apb);
    int dws;
    string modes;
    super.new("tb_transmit_packing", test_env, test_apb);
    if ($value$plusargs("packing_dws=%d", dws)) sizes = '{dws};
    sweep = $test$plusargs("packing_sweep");
    every = $test$plusargs("packing_every");
    void'($value$plusargs("packing_first=%d", first_dws));
    void'($value$plusargs("packing_last=%d", last_dws));
    if ($value$plusargs("packing_modes=%s", modes)) begin
      run_stored   = modes == "stored";
      run_streamed = modes == "streamed";
    end
    void'($value$plusargs("packing_port=%d", egress));
    if (egress == 0) source = 1;
    void'($value$plusargs("packing_source=%d", source));
  endfunction

  // List the payloads whose last DW starts an egress beat, then the controls that end inside one
  function void sweep_sizes(int width_dw);
    int beat_dw = width_dw < ROW_DW ? width_dw : ROW_DW;
    sizes.delete();
    for (int dws = beat_dw + 1; dws <= MAX_PAYLOAD_DW; dws += beat_dw) sizes.push_back(dws);
    foreach (controls[i]) if ((controls[i] - 1) % beat_dw != 0) sizes.push_back(controls[i]);
  endfunction

  function bit port_active(int port);
    return port >= 0 && port <= 8 && env.model.active(port);
  endfunction

  // List every payload size of the range
  function void every_size();
    sizes.delete();
    for (int dws = first_dws; dws <= last_dws; dws++) sizes.push_back(dws);
  endfunction

  // Wire beats per back-to-back write with a 4-DW header, and the batch's DLLP DWs spread over it
  function real wire_beats(int dws, int width_dw, int dllps);
    real framed = real'(1 + 4 + dws + 1);
    real beats = framed / real'(width_dw);
    if (beats < 1.0) beats = 1.0;
    return beats + real'(DLLP_DW * dllps) / real'(width_dw * BATCH);
  endfunction

  // Place every write above 4 GB, so that each has a 4-DW header. Writes toward the root go
  // above every downstream window.
  function bit [63:0] batch_address(int index);
    bit [63:0] base = egress == 0 ? UPSTREAM_BASE : port_prefetch_base(egress);
    return base + 64'(4 * MAX_PAYLOAD_DW * (index % 4096));
  endfunction

  // Queue writes at the source, keeping its transmit queue short
  task queue_writes(int count, int dws);
    for (int i = 0; i < count; i++) begin
      while (env.partners[source].tx_queue.size() > 16) env.wait_cycles(1);
      void'(env.agents[source].write(batch_address(batch_index++), dws));
    end
  endtask

  function bit source_acknowledged();
    return env.partners[source].replay_buffer.size() + env.partners[source].tx_queue.size() == 0;
  endfunction

  // Send writes and wait for the partner to receive every one
  task send_batch(int count, int dws, output bit done);
    int received_before = env.partners[egress].tlps_received;
    int waited = 0;
    queue_writes(count, dws);
    while (env.partners[egress].tlps_received - received_before < count && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    done = env.partners[egress].tlps_received - received_before >= count;
  endtask

  // Count the partner's beats from here on
  function void start_measure(output int dllps_before);
    env.partners[egress].tlp_beats = 0;
    env.partners[egress].beat_slots = 0;
    env.partners[egress].measuring = 1;
    dllps_before = env.partners[egress].dllps_received;
  endfunction

  // Compare the beats one batch took with the wire figure
  function void check_beats(string mode, int dws, int dllps);
    int width_dw = env.partners[egress].width_dw;
    real measured = real'(env.partners[egress].tlp_beats) / real'(BATCH);
    real wire_figure = wire_beats(dws, width_dw, dllps);
    // Allow each DLLP one idle DW as well, because a DLLP never continues into the next beat
    real limit = wire_figure + (1.0 + real'(dllps) / real'(width_dw)) / real'(BATCH);
    string check = sizes.size() == 1 ? "wire_share" : $sformatf("wire_share_%0d_%s", 4 * dws, mode);
    progress($sformatf(
             "port %0d %s, %0d-byte writes: %0.3f beats per TLP, wire %0.3f with %0d DLLPs, limit %0.3f",
             egress,
             mode,
             4 * dws,
             measured,
             wire_figure,
             dllps,
             limit
             ));
    if (measured > limit)
      missed = {missed, missed == "" ? "" : ", ", $sformatf("%s %0d", mode, dws)};

    // Report the share of the wire figure that the batch reached, so the rate stands apart from
    // the traffic checks
    env.check_rate(check, $sformatf(
                   "port %0d %s %0d-byte writes at x%0d", egress, mode, 4 * dws, width_dw / 2),
                   wire_figure / measured, wire_figure / limit);
  endfunction

  // Store a batch while the partner holds its posted credits, then return them at once
  task stored_batch(int dws);
    int held_goal;
    int received_before;
    int dllps_before;
    int waited = 0;
    progress($sformatf(
             "port %0d holds its posted credits, %0d %0d-byte writes from port %0d are stored for it",
             egress,
             BATCH,
             4 * dws,
             source
             ));

    // Queue 4-byte writes that use up the posted headers, then the measured batch. Posted writes
    // of one requester keep their order, so the batch waits behind the used-up credits while the
    // 4-byte writes are still leaving, which keeps the gap between batches short.
    env.partners[egress].hold_release[FC_P] = 1;
    held_goal = int'(env.partners[egress].held_hdr[FC_P]) + POSTED_HEADERS;
    received_before = env.partners[egress].tlps_received;
    queue_writes(POSTED_HEADERS, 1);
    queue_writes(BATCH, dws);

    // Wait until the partner holds every header credit and the switch has acknowledged the batch,
    // then give the last write time to reach the egress queue
    while ((env.partners[egress].held_hdr[FC_P] < held_goal || !source_acknowledged()) &&
           waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[egress].held_hdr[FC_P] < held_goal) begin
      env.fail("the partner did not hold the posted credits of the 4-byte writes");
      return;
    end
    if (!source_acknowledged()) begin
      env.fail("the switch never acknowledged the batch to be stored");
      return;
    end
    env.wait_cycles(STORE_SETTLE);
    if (env.partners[egress].tlps_received - received_before != POSTED_HEADERS)
      env.fail("a write passed the used-up posted credits");
    received_before += POSTED_HEADERS;

    // Return every credit in one UpdateFC and count the beats of the batch
    waited = 0;
    start_measure(dllps_before);
    env.partners[egress].hold_release[FC_P] = 0;
    while (env.partners[egress].tlps_received - received_before < BATCH && waited < 40000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.partners[egress].measuring = 0;
    if (env.partners[egress].tlps_received - received_before < BATCH) begin
      env.fail("the stored batch never arrived whole");
      return;
    end
    check_beats("stored", dws, env.partners[egress].dllps_received - dllps_before);
    env.drain(20000);
  endtask

  // Stream a batch from the source straight through to an egress no wider than it
  task streamed_batch(int dws);
    bit done;
    int dllps_before;
    progress($sformatf(
             "port %0d streams %0d %0d-byte writes to port %0d", source, BATCH, 4 * dws, egress));
    start_measure(dllps_before);
    send_batch(BATCH, dws, done);
    env.partners[egress].measuring = 0;
    if (!done) begin
      env.fail("the streamed batch never arrived whole");
      return;
    end
    check_beats("streamed", dws, env.partners[egress].dllps_received - dllps_before);
    env.drain(20000);
  endtask

  task run();
    bit up;
    int width_dw;
    int source_width_dw;
    if (!port_active(egress) || !port_active(source) || source == egress) begin
      env.fail($sformatf("ports %0d and %0d are not two ports of this strap", source, egress));
      return;
    end
    width_dw = env.partners[egress].width_dw;
    source_width_dw = env.partners[source].width_dw;
    if (sweep) sweep_sizes(width_dw);
    if (every) every_size();
    progress($sformatf(
             "port %0d advertises %0d posted headers and %0d posted data credits",
             egress,
             POSTED_HEADERS,
             POSTED_DATA
             ));
    if (sizes.size() == 0) env.fail("no payload size to run");
    foreach (sizes[i])
      if (sizes[i] < 1 || sizes[i] > MAX_PAYLOAD_DW) begin
        env.fail($sformatf("payload of %0d DWs is outside this test's credits", sizes[i]));
        return;
      end
    env.partners[egress].adv_hdr[FC_P]  = POSTED_HEADERS;
    env.partners[egress].adv_data[FC_P] = POSTED_DATA;
    set_ack_delay(0, 0);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p < 9; p++) begin
      if (!env.model.active(p)) continue;
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
      env.agents[p].max_payload = 4 * MAX_PAYLOAD_DW;
    end
    env.drain(20000);

    // Run every size stored, then streamed where the egress is narrower than the source. A run
    // of the streamed case alone also streams between ports of the same width, which cuts through.
    if (run_stored) foreach (sizes[i]) stored_batch(sizes[i]);
    if (run_streamed && (width_dw < source_width_dw || !run_stored && width_dw == source_width_dw))
      foreach (sizes[i]) streamed_batch(sizes[i]);
    if (!run_stored && !run_streamed) env.fail("+packing_modes names neither stored nor streamed");
    if (run_streamed && !run_stored && width_dw > source_width_dw)
      env.fail($sformatf("port %0d is wider than port %0d, so nothing streams", egress, source));

    if (missed == "") progress("every batch within its wire figure");
    else progress($sformatf("batches above the wire figure, by case and payload DWs: %s", missed));
  endtask
endclass
