// Data link faults against the switch

class tb_link_faults extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_link_faults", test_env, test_apb);
  endfunction

  task send_writes(int source, int count, int dws);
    for (int i = 0; i < count; i++) begin
      bit [63:0] address;
      while (env.partners[source].tx_queue.size() > 16) env.wait_cycles(1);
      address = source == 0 ? port_memory_base(1) + 64'(16 * i) % 64'h00F0_0000 :
          64'h1000_0000 + 64'(16 * i);
      void'(env.agents[source].write(address, dws));
    end
  endtask

  task run();
    bit up;
    pza_link_partner root = env.partners[0];
    pza_link_partner endpoint = env.partners[1];
    int naks_before[2];

    set_partner_credits(8, 64, 4, 64);
    set_ack_delay(0, 30);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("corrupted LCRCs and nullified TLPs from both partners");
    root.corrupt_next_lcrc = 3;
    endpoint.corrupt_next_lcrc = 3;
    root.nullify_next = 2;
    endpoint.nullify_next = 2;
    fork
      send_writes(0, 300, 16);
      send_writes(1, 300, 16);
    join
    env.drain(40000);
    if (root.naks_received == 0 || endpoint.naks_received == 0)
      env.fail($sformatf(
               "switch sent %0d Naks to the root and %0d to port 1 for corrupted TLPs",
               root.naks_received,
               endpoint.naks_received
               ));
    if (root.corrupt_next_lcrc != 0 || endpoint.corrupt_next_lcrc != 0 || root.nullify_next != 0 ||
        endpoint.nullify_next != 0)
      env.fail("not every planned LCRC corruption and nullified TLP was sent");

    begin_case(
        "Acks withheld by port 1 while its posted credits are starved: the switch must replay");
    endpoint.hold_acks = 1;
    endpoint.hold_release[0] = 1;
    send_writes(0, 40, 16);
    env.wait_cycles(8000);
    if (endpoint.duplicates == 0) env.fail("switch never replayed while Acks were withheld");
    endpoint.hold_acks = 0;
    endpoint.hold_release[0] = 0;
    env.drain(40000);

    begin_case("DLLPs dropped by both partners");
    root.drop_next_dllps = 6;
    endpoint.drop_next_dllps = 6;
    fork
      send_writes(0, 200, 4);
      send_writes(1, 200, 4);
    join
    env.drain(60000);
    if (root.drop_next_dllps != 0 || endpoint.drop_next_dllps != 0)
      env.fail("not every planned DLLP was dropped");

    begin_case(
        "dense beats: short reads packed up to 7 TLP starts per beat, and 16 DLLPs in one beat");
    for (int round = 0; round < 20; round++) begin
      root.dllp_burst = 16;
      for (int i = 0; i < 24; i++)
      void'(env.agents[0].read(port_memory_base(1) + 64'(64 * (24 * round + i)), 1));
      env.wait_cycles(40);
    end
    env.drain(40000);
    progress($sformatf(
             "densest beats from the root: %0d TLP starts, %0d DLLP starts",
             root.max_tlp_starts_sent,
             root.max_dllp_starts_sent
             ));
    if (root.max_tlp_starts_sent < 6 || root.max_dllp_starts_sent < 16)
      env.fail("the root never sent beats as dense as intended");

    begin_case("sequence numbers wrap, with a Nak of the entry at 4095");
    naks_before[0] = root.naks_received;
    naks_before[1] = endpoint.naks_received;
    root.corrupt_seq = 12'hFFF;
    endpoint.corrupt_seq = 12'hFFF;
    fork
      send_writes(0, 4400 - root.tlps_sent, 1);
      send_writes(1, 4400 - endpoint.tlps_sent, 1);
    join
    env.drain(100000);
    if (root.next_tx_seq > 12'd1000 || endpoint.next_tx_seq > 12'd1000)
      env.fail("sequence numbers did not wrap");
    if (root.corrupt_seq != -1 || endpoint.corrupt_seq != -1)
      env.fail("the TLP with sequence number 4095 was never corrupted");
    if (root.naks_received == naks_before[0] || endpoint.naks_received == naks_before[1])
      env.fail("the switch sent no Nak for the corrupted TLP at 4095");
  endtask
endclass
