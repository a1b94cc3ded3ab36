// Held reads among draining writes at x4

// Port 1 repeats one read to port 2 and seven 64-byte writes to port 3. Port 2 returns no
// non-posted credit, so the reads stay in port 1's header store while the writes drain. Posted
// credits must keep flowing, so port 1 sends writes at 90% of its link or more throughout.
class tb_header_banks extends pza_test_base;
  int held_cycles = 6000;
  int window = 2000;
  real target = 0.90;
  bit feeding;
  int reads_offered;
  int writes_offered;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_header_banks", test_env, test_apb);
  endfunction

  // Queue one read and seven writes in turn while fewer than 16 writes wait
  task feed();
    pza_link_partner link = env.partners[1];
    int position;
    while (feeding) begin
      int pending_writes = 0;
      foreach (link.tx_queue[i]) if (link.tx_queue[i].is_posted()) pending_writes++;
      while (pending_writes < 16) begin
        // Reads that found no credit wait at the partner; keep few, so writes can pass them
        if (position % 8 == 0) begin
          if (reads_waiting_at_partner() < 8) begin
            void'(env.agents[1].read(port_memory_base(2) + 64'(64 * (reads_offered % 512)), 16));
            reads_offered++;
          end
        end else begin
          void'(env.agents[1].write(port_memory_base(3) + 64'(64 * (writes_offered % 512)), 16));
          writes_offered++;
          pending_writes++;
        end
        position++;
      end
      env.wait_cycles(1);
    end
  endtask

  task run();
    bit up;
    pza_link_partner link = env.partners[1];
    int reads_held;
    real share;
    longint np_delivered_before;

    progress("port 2 advertises one non-posted header and holds its returns");
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    env.partners[1].pass_blocked = 1;
    env.partners[2].adv_hdr[FC_NP] = 1;
    env.partners[2].adv_data[FC_NP] = 1;
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress("port 1 repeats one read to port 2 and seven writes to port 3");
    env.partners[2].hold_release[FC_NP] = 1;
    np_delivered_before = env.partners[2].rx_used_hdr[FC_NP];
    feeding = 1;
    fork
      feed();
    join_none
    env.wait_cycles(window);
    for (int step = 0; step < held_cycles / window; step++) begin
      longint slots_before = link.tx_beat_slots;
      longint dws_before = link.tx_tlp_dws[FC_P];
      link.tx_measuring = 1;
      env.wait_cycles(window);
      link.tx_measuring = 0;
      share = real'(link.tx_tlp_dws[FC_P] - dws_before) /
          real'((link.tx_beat_slots - slots_before) * link.width_dw);
      reads_held = reads_offered - reads_waiting_at_partner() -
          int'(env.partners[2].rx_used_hdr[FC_NP] - np_delivered_before);
      progress($sformatf(
               "window %0d: writes take %0.1f%% of port 1's link, %0d reads held in the switch",
               step + 1,
               100.0 * share,
               reads_held
               ));
      env.check_rate("write_share", $sformatf("window %0d", step + 1), share, target);
    end
    if (reads_held <= 24)
      env.fail(
          $sformatf(
          "only %0d reads were held in the switch, so no header bank filled with reads", reads_held
          ));

    progress("port 2 returns its credits; every read must complete");
    feeding = 0;
    env.partners[2].hold_release[FC_NP] = 0;
    env.drain(60000);
    progress($sformatf("%0d reads and %0d writes offered", reads_offered, writes_offered));
  endtask

  // Reads still queued at port 1's partner, which the switch has not taken
  function int reads_waiting_at_partner();
    int count = 0;
    foreach (env.partners[1].tx_queue[i]) if (!env.partners[1].tx_queue[i].is_posted()) count++;
    return count;
  endfunction
endclass
