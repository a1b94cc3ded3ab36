// Fabric cases with every downstream port active

// Partner credits are small on ports 1, 4 and 7, large (127 headers, 2,047 data) on the root and
// ports 2, 5 and 8, and infinite on ports 3 and 6, for the whole test. At x16 no port is infinite.
class tb_fabric extends pza_test_base;
  int random_requests = 300;
  int contention_cycles = 3000;
  real fairness = 0.25;
  real contention_floor = 0.80;
  int big_write_limit = 3000;
  int back_to_back_floor = 32;
  int last;
  int contention_egress;
  int trained_wide = 1;
  int trained_narrow = 2;
  bit trained_only = $test$plusargs("trained_widths");
  bit rate_only = $test$plusargs("lower_rate");
  bit flood_stop;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_fabric", test_env, test_apb);
  endfunction

  function int credit_group(int p);
    if (p == 0) return 1;
    return p % 3 == 1 ? 0 : p % 3 == 2 ? 1 : 2;
  endfunction

  function void set_credit_groups();
    for (int p = 0; p < 9; p++) begin
      case (credit_group(
          p
      ))
        0: begin
          env.partners[p].adv_hdr  = '{2, 2, 2};
          env.partners[p].adv_data = '{32, 2, 32};
        end
        1: begin
          env.partners[p].adv_hdr  = '{127, 127, 127};
          env.partners[p].adv_data = '{2047, 2047, 2047};
        end
        default: begin
          env.partners[p].adv_hdr  = '{0, 0, 0};
          env.partners[p].adv_data = '{0, 0, 0};
        end
      endcase
    end
  endfunction

  function bit [63:0] address_in(int p, int index, int bytes);
    bit [63:0] offset = 64'(bytes * (index % 1024));
    if (p == 0) return 64'h1000_0000 + offset;
    return port_memory_base(p) + offset;
  endfunction

  function int other_port(int p);
    int q;
    do q = $urandom_range(last); while (q == p);
    return q;
  endfunction

  task wait_room(int p, int depth = 8);
    while (env.partners[p].tx_queue.size() > depth || !env.agents[p].tags_free())
      env.wait_cycles(1);
  endtask

  // Random reads and writes between every pair of ports
  task random_phase();
    progress($sformatf("%0d random requests between every pair of ports", random_requests));
    for (int i = 0; i < random_requests; i++) begin
      int source = $urandom_range(last);
      int target = other_port(source);
      int dws = 1 + $urandom_range(63);
      bit [63:0] address = address_in(target, $urandom_range(4095), 256);
      wait_room(source);
      if ($urandom_range(1)) void'(env.agents[source].write(address, dws));
      else void'(env.agents[source].read(address, dws));
      if ($urandom_range(7) == 0) env.wait_cycles($urandom_range(10));
    end
    env.drain(60000);
    for (int p = 1; p <= last; p++)
      if (credit_group(p) == 0 && env.partners[p].credits_used_up[FC_P] == 0)
        env.fail($sformatf("port %0d never had its small posted credits used up", p));
  endtask

  // A broadcast, then posted writes to every downstream port
  task broadcast_phase();
    int messages_before[9];
    progress("broadcast messages, each followed at once by writes to every downstream port");
    for (int p = 1; p <= last; p++) messages_before[p] = env.agents[p].messages.size();
    for (int round = 0; round < 4; round++) begin
      env.partners[0].send(pza_tlp::message(3'b011, 8'h7F, root_id, '{32'(round)}));
      for (int p = 1; p <= last; p++)
      void'(env.agents[0].write(address_in(p, 2048 + round, 64), 16));
    end
    env.drain(40000);
    for (int p = 1; p <= last; p++)
      if (env.agents[p].messages.size() - messages_before[p] != 4)
        env.fail($sformatf(
                 "port %0d received %0d of 4 broadcast messages",
                 p,
                 env.agents[p].messages.size() - messages_before[p]
                 ));
  endtask

  // Every other port writes to one egress; each must get a fair share
  task contention_phase(int egress);
    int delivered[9];
    int sources = 0;
    int total = 0;
    longint slots_before, beats_before, slots;
    real utilization;
    progress($sformatf("every other port sends 64-byte writes to port %0d", egress));
    env.keep_received[egress] = 1;
    env.kept[egress].delete();
    flood_stop = 0;
    for (int p = 0; p <= last; p++) begin
      automatic int source = p;
      if (source == egress) continue;
      sources++;
      fork
        begin
          int index = 0;
          while (!flood_stop) begin
            while (env.partners[source].tx_queue.size() < 6) begin
              void'(env.agents[source].write(address_in(egress, index, 64), 16));
              index++;
            end
            env.wait_cycles(1);
          end
        end
      join_none
    end
    env.wait_cycles(500);
    env.kept[egress].delete();
    slots_before = env.partners[egress].beat_slots;
    beats_before = env.partners[egress].tlp_beats;
    env.partners[egress].measuring = 1;
    env.wait_cycles(contention_cycles);
    env.partners[egress].measuring = 0;
    slots = env.partners[egress].beat_slots - slots_before;
    utilization = slots == 0 ? 0.0 : real'(env.partners[egress].tlp_beats - beats_before) / real'(slots);
    foreach (env.kept[egress][i]) begin
      int source = env.kept[egress][i].requester_id == root_id ? 0 : port_of_bus(
          env.kept[egress][i].requester_id[15:8]
      );
      if (source >= 0) delivered[source]++;
    end
    flood_stop = 1;
    env.keep_received[egress] = 0;
    progress($sformatf(
             "port %0d carried TLP data in %0.1f%% of its beat slots", egress, 100.0 * utilization
             ));

    // Eight x4 sources offer several times what one x4 egress carries, so it must stay busy
    if (sources == 8 && utilization < contention_floor)
      env.fail($sformatf(
               "port %0d carried TLP data in only %0.1f%% of its beat slots, so the sources did not contend",
               egress,
               100.0 * utilization
               ));
    for (int p = 0; p <= last; p++) if (p != egress) total += delivered[p];
    for (int p = 0; p <= last; p++) begin
      real share;
      if (p == egress) continue;
      share = total == 0 ? 0.0 : real'(delivered[p]) * sources / total;
      progress($sformatf(
               "port %0d: %0d writes to port %0d, %0.2f of an equal share",
               p,
               delivered[p],
               egress,
               share
               ));
      if (share < 1.0 - fairness || share > 1.0 + fairness)
        env.fail($sformatf(
                 "port %0d gets %0.2f of an equal share of port %0d, outside %0.2f to %0.2f",
                 p,
                 share,
                 egress,
                 1.0 - fairness,
                 1.0 + fairness
                 ));
    end
    env.drain(40000);
  endtask

  function int port_of_bus(bit [7:0] bus);
    for (int p = 1; p <= last; p++) if (bus == port_bus(p)) return p;
    return -1;
  endfunction

  // One 512-byte write among a flood of 64-byte writes to a port that returns credits slowly
  task big_write_phase(int egress);
    pza_tlp big;
    int small_after = 0;
    int waited = 0;
    progress($sformatf(
             "a 512-byte write from the root among 64-byte writes to port %0d with 32 posted data credits",
             egress
             ));
    flood_stop = 0;
    env.partners[egress].release_delay_min = 20;
    env.partners[egress].release_delay_max = 60;
    for (int p = 1; p <= last; p++) begin
      automatic int source = p;
      if (source == egress) continue;
      fork
        begin
          int index = 0;
          while (!flood_stop) begin
            while (env.partners[source].tx_queue.size() < 4) begin
              void'(env.agents[source].write(address_in(egress, 64 * source + index % 64, 64), 16));
              index++;
            end
            env.wait_cycles(1);
          end
        end
      join_none
    end
    env.wait_cycles(500);
    env.keep_received[egress] = 1;
    env.kept[egress].delete();
    big = env.agents[0].write(address_in(egress, 16, 512), 128);
    while (waited < big_write_limit) begin
      bit found = 0;
      foreach (env.kept[egress][i]) if (env.kept[egress][i].key() == big.key()) found = 1;
      if (found) break;
      env.wait_cycles(10);
      waited += 10;
    end
    env.kept[egress].delete();
    env.wait_cycles(300);
    small_after = env.kept[egress].size();
    flood_stop = 1;
    env.keep_received[egress] = 0;
    progress($sformatf(
             "the 512-byte write arrived after %0d cycles, %0d small writes in the 300 cycles after it",
             waited,
             small_after
             ));
    if (waited >= big_write_limit)
      env.fail($sformatf("the 512-byte write starves for %0d cycles", big_write_limit));
    if (small_after == 0) env.fail("the small writes did not keep flowing, so nothing competed");
    env.drain(40000);
    env.partners[egress].release_delay_min = 4;
    env.partners[egress].release_delay_max = 40;
  endtask

  // Find a delivered TLP among those kept at an egress
  function bit kept_at(int egress, pza_tlp tlp);
    foreach (env.kept[egress][i]) if (env.kept[egress][i].key() == tlp.key()) return 1;
    return 0;
  endfunction

  // Send isolated 512-byte writes from ingress to egress, each stalled by a PHY gap inside it
  task stalled_writes(int ingress, int egress, int count, int index);
    int nullified_before = env.partners[egress].nullified_received;
    env.keep_received[egress] = 1;
    env.kept[egress].delete();
    for (int i = 0; i < count; i++) begin
      pza_tlp write;

      // Start the write two beats ahead of a rate-matching gap of its PHY
      env.partners[ingress].align_gap_beats = 2;
      write = env.agents[ingress].write(address_in(egress, index + 2 * i, 512), 128);
      env.drain(5000);

      if (write.stream_gaps == 0)
        env.fail($sformatf(
                 "port %0d sent its write to port %0d without a gap inside it", ingress, egress));
      if (!kept_at(egress, write))
        env.fail($sformatf("the write from port %0d never reached port %0d whole", ingress, egress
                 ));
    end
    if (env.partners[egress].nullified_received != nullified_before)
      env.fail($sformatf(
               "port %0d received %0d nullified TLPs from writes that ended good",
               egress,
               env.partners[egress].nullified_received - nullified_before
               ));
    env.keep_received[egress] = 0;
    env.kept[egress].delete();
  endtask

  // Check when each pair's writes were requested against the forwarding mode of the model
  function void check_forwarding(int ingresses[$], int egresses[$], int count,
                                 bit check_cut_through);
    foreach (ingresses[k]) begin
      int ingress = ingresses[k];
      int egress = egresses[k];
      int early = env.latency_split.early_requests[ingress][egress];
      int late = env.latency_split.late_requests[ingress][egress];
      bit cut_through = env.model.cuts_through(ingress, egress);
      string mode = "store-and-forward";
      if (cut_through) mode = "cut-through";
      progress($sformatf(
               "port %0d (x%0d) to port %0d (x%0d), %s: %0d of %0d requested before the last beat, %0d after",
               ingress,
               env.model.link_lanes(
                   ingress
               ),
               egress,
               env.model.link_lanes(
                   egress
               ),
               mode,
               early,
               count,
               late
               ));
      if (!cut_through && (early != 0 || late != count))
        env.fail($sformatf(
                 "port %0d to port %0d is store-and-forward, yet %0d of %0d writes were requested before their last beat",
                 ingress,
                 egress,
                 early,
                 early + late
                 ));
      if (cut_through && check_cut_through && early != count)
        env.fail($sformatf(
                 "port %0d to port %0d is cut-through, yet %0d of %0d writes were requested before their last beat",
                 ingress,
                 egress,
                 early,
                 count
                 ));
      env.latency_split.early_requests[ingress][egress] = 0;
      env.latency_split.late_requests[ingress][egress]  = 0;
    end
  endfunction

  // Isolated 512-byte writes over every width pair at the strap widths, stalled inside by a PHY gap.
  // At these widths a write can end before the ingress has routed its header, so its request time
  // shows store-and-forward only. The trained and rate phases check cut-through on longer writes.
  task forwarding_phase();
    int ingresses[$];
    int egresses [$];
    if (last >= 3) begin
      ingresses = '{0, 1, 2, 3};
      egresses  = '{1, 0, 3, 2};
    end else begin
      ingresses = '{0, 1, 1, 2};
      egresses  = '{1, 0, 2, 1};
    end
    progress("isolated 512-byte writes over every width pair, each with a PHY gap inside it");
    env.latency_split.measuring = 1;
    foreach (ingresses[k]) stalled_writes(ingresses[k], egresses[k], 4, 32);
    env.latency_split.measuring = 0;
    check_forwarding(ingresses, egresses, 4, 0);
  endtask

  // Retrain a downstream port at a width below its strap, or at a lower rate code
  task train(int p, int lanes, int rate = 5);
    progress($sformatf(
             "port %0d retrains at x%0d and rate code %0d, its strap being x%0d",
             p,
             lanes,
             rate,
             env.model.port_width(
                 p
             )
             ));
    env.drain(20000);
    env.hold_link_down[p] = 1;
    env.wait_cycles(20);
    env.trained_lanes[p] = lanes;
    env.partners[p].trained_lanes = lanes;
    env.model.trained_lanes[p] = lanes;
    env.trained_rate[p] = rate;
    env.partners[p].trained_rate = rate;
    env.model.trained_rate[p] = rate;
    env.latency_split.set_width(p, lanes);
    env.hold_link_down[p] = 0;
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(p);
    if (!env.partners[p].active())
      env.fail($sformatf("port %0d did not come back at x%0d", p, lanes));
  endtask

  // Writes between links trained below their strap, which decide cut-through by trained lanes
  task trained_phase();
    int ingresses[$] = '{trained_wide, trained_narrow, trained_wide};
    int egresses [$] = '{trained_narrow, trained_wide, 0};
    train(trained_wide, 2);
    train(trained_narrow, 1);
    progress("isolated 512-byte writes between ports trained at x2 and x1 and the root");
    env.latency_split.measuring = 1;
    foreach (ingresses[k]) stalled_writes(ingresses[k], egresses[k], 4, 48);
    env.latency_split.measuring = 0;
    check_forwarding(ingresses, egresses, 4, 1);
  endtask

  // Two downstream ports at their strap width and 5 GT/s, so that a 512-byte write lasts long
  // enough at its ingress to show its request time. They cut through to each other, and toward
  // the root they store and forward.
  task rate_phase();
    int ingresses[$] = '{trained_wide, trained_narrow, trained_wide};
    int egresses [$] = '{trained_narrow, trained_wide, 0};
    train(trained_wide, env.model.port_width(trained_wide), 2);
    train(trained_narrow, env.model.port_width(trained_narrow), 2);
    progress("isolated 512-byte writes between two ports at 5 GT/s and from one to the root");
    env.latency_split.measuring = 1;
    foreach (ingresses[k]) stalled_writes(ingresses[k], egresses[k], 4, 112);
    env.latency_split.measuring = 0;
    check_forwarding(ingresses, egresses, 4, 1);
  endtask

  // First booking of a pair made since a cycle, or booked -1
  function latency_record_t booking_since(int ingress, int egress, longint since);
    latency_record_t none;
    none.booked = -1;
    foreach (env.latency_split.recent[i]) begin
      latency_record_t record = env.latency_split.recent[i];
      if (record.requester == ingress && record.egress == egress && record.booked >= since)
        return record;
    end
    return none;
  endfunction

  // A cut-through write that ends bad, or loses its link, must leave the egress nullified
  task bad_end_phase(int source, int target, bit drop_link);
    int nullified_before = env.partners[target].nullified_received;
    longint since = env.cycle;
    longint bad_cycle;
    longint start;
    latency_record_t booking;
    pza_tlp write;
    if (drop_link)
      progress(
          $sformatf(
          "a 512-byte write from port %0d to port %0d loses its link after 120 DWs", source, target
          ));
    else progress($sformatf("a 512-byte write from port %0d to port %0d ends bad", source, target));
    if (!env.model.cuts_through(source, target))
      env.fail($sformatf("the model does not cut through from port %0d to port %0d", source, target
               ));
    if (drop_link) env.partners[source].drop_link_after_dws = 120;
    else env.partners[source].nullify_next = 1;
    write = env.agents[source].write(address_in(target, 64 + int'(drop_link), 512), 128);
    env.wait_cycles(2000);

    // Name the cycles the write started and went bad at its source
    if (drop_link) begin
      start = write.first_cycle;
      bad_cycle = env.partners[source].link_drop_cycle;
      if (env.partners[source].drop_link_after_dws >= 0 || bad_cycle < since)
        env.fail($sformatf("port %0d never lost its link inside the write", source));
    end else begin
      start = env.partners[source].bad_start_cycle;
      bad_cycle = env.partners[source].bad_end_cycle;
      if (env.partners[source].nullify_next != 0 || bad_cycle < since)
        env.fail($sformatf("port %0d never sent the bad-ending write", source));
    end

    // The write must have been requested before it went bad, and reach the egress nullified
    booking = booking_since(source, target, since);
    if (booking.booked < 0)
      env.fail($sformatf("the write from port %0d was never booked to port %0d", source, target));
    else begin
      progress($sformatf(
               "requested %0d cycles and booked %0d cycles after it started, went bad %0d cycles after it started",
               booking.eligible - start,
               booking.booked - start,
               bad_cycle - start
               ));
      if (booking.eligible >= bad_cycle)
        env.fail($sformatf(
                 "the write was requested %0d cycles after it went bad, so it was not in cut-through",
                 booking.eligible - bad_cycle
                 ));
    end
    if (env.partners[target].nullified_received - nullified_before != 1)
      env.fail($sformatf(
               "port %0d saw %0d nullified TLPs, the cut-through write must end bad there",
               target,
               env.partners[target].nullified_received - nullified_before
               ));
    else
      progress($sformatf(
               "port %0d received it nullified, its first beat %0d cycles after the write started",
               target,
               env.partners[target].nullified_start_cycle - start
               ));

    // Bring the link back, then the same path must carry writes again
    if (drop_link) begin
      env.wait_link_active(20000);
      env.wait_cycles(300);
      env.port_settled(source);
    end
    env.drain(20000);
    stalled_writes(source, target, 2, 96);
  endtask

  // Back-to-back short writes from the root, spread over the downstream ports
  task wire_rate_phase(int dws, int count);
    int sent_before = env.partners[0].tlps_sent;
    progress($sformatf("%0d back-to-back %0d-byte writes from the root", count, 4 * dws));
    env.partners[0].max_tlp_starts_sent = 0;
    env.partners[0].max_back_to_back = 0;
    for (int i = 0; i < count; i++) begin
      while (env.partners[0].tx_queue.size() > 32) env.wait_cycles(1);
      void'(env.agents[0].write(address_in(1 + i % last, 12288 + i, 256), dws));
    end
    env.drain(60000);
    progress($sformatf(
             "root packed up to %0d TLP starts in a beat and sent up to %0d TLPs with no idle DW between them",
             env.partners[0].max_tlp_starts_sent,
             env.partners[0].max_back_to_back
             ));
    if (env.partners[0].tlps_sent - sent_before < count)
      env.fail("the root did not send every write");
    // Two starts share a beat only when a framed write is shorter than the beat
    if (dws + 5 < env.partners[0].width_dw && env.partners[0].max_tlp_starts_sent < 2)
      env.fail("the root never sent two writes in one beat, so they were not back to back");
    if (env.partners[0].max_back_to_back < back_to_back_floor)
      env.fail($sformatf(
               "the root sent at most %0d TLPs back to back, fewer than %0d, so the wire rate was not reached",
               env.partners[0].max_back_to_back,
               back_to_back_floor
               ));
  endtask

  // Hold a large partner's posted credits and flood it, so the switch must stop at its limit
  task large_credit_phase(int egress);
    int used_up_before = env.partners[egress].credits_used_up[FC_P];
    progress($sformatf(
             "port %0d returns no posted credits while 160 64-byte writes are sent to it", egress));
    env.partners[egress].hold_release[FC_P] = 1;
    for (int i = 0; i < 160; i++) begin
      int source = other_port(egress);
      wait_room(source);
      void'(env.agents[source].write(address_in(egress, 4096 + i, 64), 16));
    end
    env.wait_cycles(3000);
    progress($sformatf(
             "port %0d holds %0d posted headers and %0d data credits of the %0d and %0d it advertised",
             egress,
             env.partners[egress].held_hdr[FC_P],
             env.partners[egress].held_data[FC_P],
             env.partners[egress].adv_hdr[FC_P],
             env.partners[egress].adv_data[FC_P]
             ));
    if (env.partners[egress].credits_used_up[FC_P] == used_up_before)
      env.fail($sformatf("the switch never used up the posted credits of port %0d", egress));
    env.partners[egress].hold_release[FC_P] = 0;
    env.drain(40000);
  endtask

  // Infinite partner credits must have carried every class
  function void check_infinite_credits();
    for (int p = 0; p <= last; p++) begin
      if (credit_group(p) != 2) continue;
      progress($sformatf(
               "port %0d with infinite credits held at most %0d P, %0d NP and %0d CPL TLPs at once",
               p,
               env.partners[p].max_held_hdr[FC_P],
               env.partners[p].max_held_hdr[FC_NP],
               env.partners[p].max_held_hdr[FC_CPL]
               ));
      for (int c = 0; c < 3; c++)
      if (env.partners[p].max_held_hdr[c] == 0)
        env.fail($sformatf(
                 "port %0d with infinite credits received no %s TLP", p, fc_name(fc_class_e'(c))));
    end
  endfunction

  task run();
    bit up;
    last = env.model.num_active() - 1;
    contention_egress = last >= 3 ? 3 : 2;
    set_credit_groups();
    set_ack_delay(0, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p <= last; p++) begin
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
      env.agents[p].max_payload = 512;
    end
    env.drain(20000);

    if (trained_only) begin
      trained_phase();
      return;
    end
    if (rate_only) begin
      rate_phase();
      return;
    end

    random_phase();
    large_credit_phase(0);
    large_credit_phase(2);
    broadcast_phase();
    contention_phase(contention_egress);
    big_write_phase(1);
    forwarding_phase();
    wire_rate_phase(16, 400);
    wire_rate_phase(33, 300);
    check_infinite_credits();

    // Train both ends at x1, so a write lasts long enough to be requested before it goes bad
    train(trained_wide, 1);
    train(trained_narrow, 1);
    bad_end_phase(trained_wide, trained_narrow, 0);
    bad_end_phase(trained_wide, trained_narrow, 1);
  endtask
endclass
