// Transmit packing of mixed and local TLPs

class tb_transmit_mixed extends pza_test_base;
  localparam int BATCH = 48;
  localparam int MAX_PAYLOAD_DW = 128;
  localparam int DLLP_DW = 2;
  localparam int POSTED_HEADERS = 127;
  localparam int POSTED_DATA = 2047;

  // Payload DWs in the order sent, repeated over the batch. At every beat width this puts starts
  // behind ends in the last two DWs of a beat, ends beside the next start, and short TLPs whose
  // start pushes the next one to DW 0 of the following beat.
  int sizes[$] = '{118, 10, 40, 1, 120};
  int ports[$];
  bit run_stored = 1;
  bit run_streamed = 1;
  int batch_index;
  string missed;

  // Beat span of the batch in flight
  int span_port = -1;
  int span_goal;
  int span_base;
  bit span_started;
  bit span_done;
  longint span_slots;
  int span_dllps;

  // +mixed_ports lists the egress ports as digits (13 for ports 1 and 3), and +packing_modes=stored
  // or streamed runs one of the two cases
  function new(pza_env test_env, pza_apb test_apb, string test_name = "tb_transmit_mixed");
    string digits;
    string modes;
    super.new(test_name, test_env, test_apb);
    if (!$value$plusargs("mixed_ports=%s", digits)) digits = "1";
    for (int i = 0; i < digits.len(); i++) ports.push_back(int'(digits[i]) - int'("0"));
    if ($value$plusargs("packing_modes=%s", modes)) begin
      run_stored   = modes == "stored";
      run_streamed = modes == "streamed";
    end
  endfunction

  // Beats from the first start to the last end of frames packed by the rule. Each frame follows
  // the LCRC before it at once, unless its beat already holds a start.
  static function int packed_beats(int frames[$], int beat_dw);
    int next_dw = 0;
    int start_beat = -1;
    foreach (frames[i]) begin
      if (next_dw / beat_dw == start_beat) next_dw = (start_beat + 1) * beat_dw;
      start_beat = next_dw / beat_dw;
      next_dw += frames[i];
    end
    return (next_dw + beat_dw - 1) / beat_dw;
  endfunction

  // Print where the rule starts each frame, to compare with the partners' +trace_links lines
  function void show_packing(int frames[$], int beat_dw);
    int next_dw = 0;
    int start_beat = -1;
    foreach (frames[i]) begin
      if (next_dw / beat_dw == start_beat) next_dw = (start_beat + 1) * beat_dw;
      start_beat = next_dw / beat_dw;
      progress($sformatf(
               "rule: TLP %0d of %0d DWs starts in beat %0d at DW %0d",
               i,
               frames[i],
               start_beat,
               next_dw % beat_dw
               ));
      next_dw += frames[i];
    end
  endfunction

  // Sequence DW, TLP and LCRC
  static function int frame_dw(pza_tlp tlp);
    return 1 + tlp.size_dw() + 1;
  endfunction

  // Open the span of the next batch at one egress
  function void open_span(int port, int goal);
    span_port = port;
    span_goal = goal;
    span_base = env.partners[port].tlps_received;
    span_started = 0;
    span_done = 0;
    span_slots = 0;
    span_dllps = 0;
  endfunction

  // Count PHY beat slots from the first beat that carries TLP DWs to the beat of the last end
  task watch_span();
    forever begin
      pza_link_partner partner;
      env.wait_cycles(1);
      if (span_port < 0 || span_done) continue;
      partner = env.partners[span_port];
      if (!span_started && partner.slot_data) begin
        span_started = 1;
        span_dllps   = partner.dllps_received;
      end
      if (span_started && partner.slot_ready) span_slots++;
      if (span_started && partner.tlps_received - span_base >= span_goal) begin
        span_done  = 1;
        span_dllps = partner.dllps_received - span_dllps;
      end
    end
  endtask

  task wait_span(int limit);
    int waited = 0;
    while (!span_done && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
  endtask

  // Compare the span with the rule's beats and the DWs of the DLLPs sent in it
  function void check_span(string check, string what, int frames[$]);
    int  beat_dw = env.partners[span_port].width_dw;
    int  rule_beats = packed_beats(frames, beat_dw);
    real figure = real'(rule_beats) + real'(DLLP_DW * span_dllps) / real'(beat_dw);
    // Allow one beat at the edge of the batch and one idle DW per DLLP, which never crosses a beat
    real limit = figure + 1.0 + real'(span_dllps) / real'(beat_dw);
    progress($sformatf(
             "%s: %0d beats for %0d TLPs, rule %0d beats, %0d DLLPs, limit %0.2f",
             what,
             span_slots,
             frames.size(),
             rule_beats,
             span_dllps,
             limit
             ));
    if ($test$plusargs("trace_links")) show_packing(frames, beat_dw);
    if (real'(span_slots) > limit) missed = {missed, missed == "" ? "" : ", ", check};
    env.check_rate(check, what, figure / real'(span_slots), figure / limit);
  endfunction

  function bit [63:0] batch_address(int port);
    return port_prefetch_base(port) + 64'(4 * MAX_PAYLOAD_DW * (batch_index++ % 4096));
  endfunction

  // Queue writes of the given sizes from the root to one port
  task root_writes(int port, int count, int dws[$], ref pza_tlp sent[$]);
    for (int i = 0; i < count; i++) begin
      while (env.partners[0].tx_queue.size() > 16) env.wait_cycles(1);
      sent.push_back(env.agents[0].write(batch_address(port), dws[i%dws.size()]));
    end
  endtask

  task wait_received(int port, int goal, int limit, output bit done);
    int waited = 0;
    while (env.partners[port].tlps_received < goal && waited < limit) begin
      env.wait_cycles(1);
      waited++;
    end
    done = env.partners[port].tlps_received >= goal;
  endtask

  // Hold a class at a partner until one TLP per advertised header has arrived
  task use_up_headers(int port, fc_class_e fc_class, int headers, output bit done);
    int waited = 0;
    while (env.partners[port].held_hdr[fc_class] < headers && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    done = env.partners[port].held_hdr[fc_class] >= headers;
  endtask

  // Store a mixed batch while the partner holds its posted credits, then return them at once
  task stored_batch(int port);
    pza_tlp fillers[$];
    pza_tlp writes[$];
    int frames[$];
    int received_before;
    bit done;
    begin_case($sformatf(
               "port %0d holds its posted credits, %0d mixed writes are stored for it", port, BATCH
               ));

    // Use up the posted headers with one-DW writes
    env.partners[port].hold_release[FC_P] = 1;
    root_writes(port, POSTED_HEADERS, '{1}, fillers);
    use_up_headers(port, FC_P, POSTED_HEADERS, done);
    if (!done) begin
      env.fail("the partner never held every posted header");
      return;
    end

    // Queue the measured batch behind them
    received_before = env.partners[port].tlps_received;
    root_writes(port, BATCH, sizes, writes);
    while (env.partners[0].tx_queue.size() > 0) env.wait_cycles(1);
    env.wait_cycles(1000);
    if (env.partners[port].tlps_received != received_before)
      env.fail("a write passed the used-up posted credits");

    // Return every credit in one UpdateFC and count the beats of the batch
    open_span(port, BATCH);
    env.partners[port].hold_release[FC_P] = 0;
    wait_span(40000);
    if (!span_done) begin
      env.fail("the stored batch never arrived whole");
      return;
    end
    foreach (writes[i]) frames.push_back(frame_dw(writes[i]));
    check_span($sformatf("stored_port%0d", port), $sformatf(
               "port %0d stored mixed writes at x%0d", port, env.partners[port].width_dw / 2),
               frames);
    env.drain(20000);
  endtask

  // Stream a mixed batch from the root straight through to a narrower port
  task streamed_batch(int port);
    pza_tlp writes[$];
    int frames[$];
    begin_case($sformatf("the root streams %0d mixed writes to port %0d", BATCH, port));
    open_span(port, BATCH);
    root_writes(port, BATCH, sizes, writes);
    wait_span(40000);
    if (!span_done) begin
      env.fail("the streamed batch never arrived whole");
      return;
    end
    foreach (writes[i]) frames.push_back(frame_dw(writes[i]));
    check_span($sformatf("streamed_port%0d", port), $sformatf(
               "port %0d streamed mixed writes at x%0d", port, env.partners[port].width_dw / 2),
               frames);
    env.drain(20000);
  endtask

  // Bring the switch up with Max_Payload_Size 512 bytes on every bridge
  task start_switch(output bit ready);
    ready = 0;
    set_ack_delay(0, 0);
    bring_up(ready);
    if (!ready) return;
    enumerate();
    ready = enumerated;
    if (!ready) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p < 9; p++) begin
      if (!env.model.active(p)) continue;
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
      env.agents[p].max_payload = 4 * MAX_PAYLOAD_DW;
    end
    env.drain(20000);
    fork
      watch_span();
    join_none
  endtask

  virtual task run();
    bit ready;
    foreach (ports[i])
      if (ports[i] < 1 || ports[i] > 8 || !env.model.active(ports[i])) begin
        env.fail($sformatf(
                 "+mixed_ports names port %0d, which is not an active downstream port", ports[i]));
        return;
      end
    if (!run_stored && !run_streamed) begin
      env.fail("+packing_modes names neither stored nor streamed");
      return;
    end
    progress($sformatf(
             "ports %p advertise %0d posted headers and %0d data credits",
             ports,
             POSTED_HEADERS,
             POSTED_DATA
             ));
    foreach (ports[i]) begin
      env.partners[ports[i]].adv_hdr[FC_P]  = POSTED_HEADERS;
      env.partners[ports[i]].adv_data[FC_P] = POSTED_DATA;
    end
    start_switch(ready);
    if (!ready) return;

    // Run each port stored, then streamed where it is narrower than the root
    foreach (ports[i]) begin
      int port = ports[i];
      bit narrower = env.partners[port].width_dw < env.partners[0].width_dw;
      if (run_stored) stored_batch(port);
      if (run_streamed && narrower) streamed_batch(port);
      if (run_streamed && !run_stored && !narrower)
        env.fail($sformatf("port %0d is not narrower than the root, so nothing streams", port));
    end

    if (missed == "") progress("every batch within the beats of the packing rule");
    else progress($sformatf("batches above the beats of the packing rule: %s", missed));
  endtask
endclass

// The switch's own completions wait at the upstream egress beside crossed writes
class tb_transmit_local extends tb_transmit_mixed;
  localparam int LOCAL = 8;
  localparam int SOURCE = 1;
  localparam bit [63:0] ROOT_MEMORY = 64'h0000_0100_0000_0000;
  localparam bit [63:0] UNCLAIMED = 64'h0000_0200_0000_0000;
  int root_index;

  function new(pza_env test_env, pza_apb test_apb);
    super.new(test_env, test_apb, "tb_transmit_local");
  endfunction

  // Queue writes of the given sizes from the source port to the root's memory
  task source_writes(int count, int dws[$], ref pza_tlp sent[$]);
    for (int i = 0; i < count; i++) begin
      while (env.partners[SOURCE].tx_queue.size() > 16) env.wait_cycles(1);
      sent.push_back(
          env.agents[SOURCE].write(
          ROOT_MEMORY + 64'(4 * MAX_PAYLOAD_DW * (root_index++ % 4096)), dws[i%dws.size()]));
    end
  endtask

  // Ask the switch for a completion of its own: a configuration read of a bridge or, for odd
  // indices, a memory read that no window claims
  function void local_request(int index);
    pza_tlp request;
    if (index % 2 == 0)
      request = pza_tlp::cfg_request(
          0,
          (index / 2) % 2 == 1,
          bridge_target(
              (index / 2) % 2
          ),
          12'h000,
          0,
          4'hF,
          root_id,
          env.agents[0].allocate_tag()
      );
    else request = pza_tlp::mem_read(UNCLAIMED, 1, root_id, env.agents[0].allocate_tag());
    env.agents[0].request(request);
  endfunction

  virtual task run();
    pza_link_partner root = env.partners[0];
    pza_tlp fillers[$];
    pza_tlp writes[$];
    int frames[$];
    int received_before;
    int kept_before;
    int next_write;
    bit ready;
    bit done;
    progress(
        $sformatf(
        "the root advertises %0d posted headers and %0d completion headers", POSTED_HEADERS, LOCAL
        ));
    root.adv_hdr[FC_P] = POSTED_HEADERS;
    root.adv_data[FC_P] = POSTED_DATA;
    root.adv_hdr[FC_CPL] = LOCAL;
    root.adv_data[FC_CPL] = LOCAL;
    start_switch(ready);
    if (!ready) return;

    // Use up the root's posted and completion headers
    begin_case($sformatf("the root holds its posted and completion credits"));
    root.hold_release[FC_P]   = 1;
    root.hold_release[FC_CPL] = 1;
    source_writes(POSTED_HEADERS, '{1}, fillers);
    for (int i = 0; i < LOCAL; i++) local_request(2 * (i % 2));
    use_up_headers(0, FC_P, POSTED_HEADERS, done);
    if (done) use_up_headers(0, FC_CPL, LOCAL, done);
    if (!done) begin
      env.fail("the root never held every posted and completion header");
      return;
    end

    // Queue mixed writes toward the root and the switch's own completions between them
    begin_case($sformatf(
               "port %0d sends %0d mixed writes to the root, which asks for %0d answers",
               SOURCE,
               BATCH,
               LOCAL
               ));
    received_before = root.tlps_received;
    env.keep_received[0] = 1;
    kept_before = env.kept[0].size();
    for (int i = 0; i < LOCAL; i++) begin
      source_writes(BATCH / LOCAL, sizes, writes);
      local_request(i);
    end
    while (root.tx_queue.size() > 0 || env.partners[SOURCE].tx_queue.size() > 0) env.wait_cycles(1);
    env.wait_cycles(1000);
    if (root.tlps_received != received_before) env.fail("a TLP passed the root's used-up credits");

    // Return both classes at once and count the beats of everything that waited
    open_span(0, BATCH + LOCAL);
    root.hold_release[FC_P]   = 0;
    root.hold_release[FC_CPL] = 0;
    wait_span(40000);
    if (!span_done) begin
      env.fail("the waiting writes and completions never arrived whole");
      return;
    end

    // Take the order between writes and completions as sent, because the local queue has no order
    // against the other ingress ports
    env.wait_cycles(2);
    for (int i = kept_before; i < kept_before + BATCH + LOCAL && i < env.kept[0].size(); i++) begin
      pza_tlp tlp = env.kept[0][i];
      if (tlp.is_cpl()) frames.push_back(1 + (tlp.has_data() ? 4 : 3) + 1);
      else if (next_write < writes.size()) frames.push_back(frame_dw(writes[next_write++]));
      else env.fail($sformatf("TLP beyond the batch at the root: %s", tlp.describe()));
    end
    env.keep_received[0] = 0;
    if (frames.size() != BATCH + LOCAL)
      env.fail($sformatf("%0d TLPs of the batch kept at the root", frames.size()));
    if (next_write != BATCH)
      env.fail($sformatf("%0d of %0d writes in the batch at the root", next_write, BATCH));
    check_span("local_port0", "local completions beside crossed writes at x16", frames);
    env.drain(20000);

    if (missed == "") progress("every batch within the beats of the packing rule");
    else progress($sformatf("batches above the beats of the packing rule: %s", missed));
  endtask
endclass
