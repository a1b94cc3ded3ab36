// Broadcast messages with data among posted writes

class tb_broadcast_data extends pza_test_base;
  localparam bit [7:0] VENDOR_DEFINED_TYPE1 = 8'h7F;
  localparam bit [15:0] MESSAGE_VENDOR = 16'h1AB4;
  localparam int BROADCAST_DWS = 8;
  int rounds = 300;
  int down_round = 100;
  int up_round = 200;
  int victim;
  pza_tlp broadcasts[$];
  pza_tlp writes[$];
  int write_targets[$];
  longint write_index[9];
  longint settled_cycle = -1;  // the victim is certain again from here

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_broadcast_data", test_env, test_apb);
    void'($value$plusargs("rounds=%d", rounds));
  endfunction

  // Vendor_Defined Type 1 message broadcast from the root, with the round in its last header DW
  function pza_tlp vendor_broadcast(int round);
    bit [31:0] data[$];
    pza_tlp tlp;
    for (int i = 0; i < BROADCAST_DWS; i++) data.push_back($urandom());
    tlp = pza_tlp::message(3'b011, VENDOR_DEFINED_TYPE1, root_id, data);
    tlp.address = {16'h0000, MESSAGE_VENDOR, 32'(round)};
    return tlp;
  endfunction

  // Wait for room in the root's queue, so the stream stays continuous without piling up
  task wait_root_room();
    while (env.partners[0].tx_queue.size() >= 8) env.wait_cycles(1);
  endtask

  // One broadcast, then a write of random length to every downstream port, twice
  task send_round(int round);
    int last = env.model.num_active() - 1;
    pza_tlp tlp;

    wait_root_room();
    tlp = vendor_broadcast(round);
    env.partners[0].send(tlp);
    broadcasts.push_back(tlp);

    for (int pass = 0; pass < 2; pass++)
      for (int p = 1; p <= last; p++) begin
        bit [63:0] address = port_memory_base(p) + 64'(128 * write_index[p]);
        write_index[p]++;
        wait_root_room();
        writes.push_back(env.agents[0].write(address, 1 + $urandom_range(31)));
        write_targets.push_back(p);
      end
  endtask

  // Every write must have left its exact data at the endpoint, apart from writes to the victim
  // that went on the wire before it settled, which may be lost
  function void check_write_data();
    int intact = 0;
    int corrupt = 0;
    int skipped = 0;
    foreach (writes[i]) begin
      pza_tlp tlp = writes[i];
      pza_agent endpoint = env.agents[write_targets[i]];
      bit good = 1;
      if (write_targets[i] == victim && tlp.first_cycle <= settled_cycle) begin
        skipped++;
        continue;
      end
      foreach (tlp.payload[k])
      if (!endpoint.memory.exists(
              tlp.address + 4 * k
          ) || endpoint.memory[tlp.address+4*k] != tlp.payload[k])
        good = 0;
      if (good) intact++;
      else begin
        corrupt++;
        if (corrupt <= 5)
          env.fail($sformatf(
                   "port %0d holds other data than %s sent at cycle %0d",
                   write_targets[i],
                   tlp.describe(),
                   tlp.first_cycle
                   ));
      end
    end
    progress($sformatf(
             "%0d writes arrived intact, %0d corrupt or missing, %0d to a port going down",
             intact,
             corrupt,
             skipped
             ));
    if (intact == 0) env.fail("no write was checked");
  endfunction

  // Every port that stayed up must have taken every broadcast with its data
  function void count_broadcasts();
    int last = env.model.num_active() - 1;
    for (int p = 1; p <= last; p++) begin
      int seen = 0;
      foreach (env.agents[p].messages[i])
      if (env.agents[p].messages[i].msg_code == VENDOR_DEFINED_TYPE1) seen++;
      progress($sformatf("port %0d took %0d of %0d broadcasts", p, seen, broadcasts.size()));
      if (p != victim && seen != broadcasts.size())
        env.fail($sformatf("port %0d took %0d broadcasts, %0d were sent", p, seen, broadcasts.size()
                 ));
    end
  endfunction

  task run();
    bit up;
    victim = env.model.num_active() - 1;

    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case($sformatf(
               "%0d rounds of a %0d-byte broadcast and writes to every downstream port",
               rounds,
               4 * BROADCAST_DWS
               ));
    for (int round = 0; round < rounds; round++) begin
      // Take the victim's link down, then back up, while the stream runs
      if (round == down_round) begin
        begin_case($sformatf("round %0d: port %0d link down while the stream runs", round, victim));
        env.hold_link_down[victim] = 1;
      end
      if (round == up_round) begin
        begin_case($sformatf("round %0d: port %0d link back up while the stream runs", round, victim
                   ));
        env.hold_link_down[victim] = 0;
        fork
          begin
            env.wait_cycles(200);
            env.wait_link_active(20000);
            env.wait_cycles(200);
            env.port_settled(victim);
            settled_cycle = env.cycle;
            progress($sformatf("port %0d settled", victim));
          end
        join_none
      end
      if (round % 50 == 0 && round != 0)
        progress($sformatf("%0d rounds sent, %0d TLPs delivered", round, env.scoreboard.delivered));
      send_round(round);
    end

    begin_case("drain");
    while (settled_cycle < 0) env.wait_cycles(1);
    env.drain(40000);
    check_write_data();
    count_broadcasts();
  endtask
endclass
