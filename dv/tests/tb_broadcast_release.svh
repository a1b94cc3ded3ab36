// Broadcast release behind consumed messages

class tb_broadcast_release extends pza_test_base;
  localparam bit [7:0] VENDOR_DEFINED_TYPE1 = 8'h7F;
  localparam bit [15:0] MESSAGE_VENDOR = 16'h1AB4;
  localparam int ROUNDS = 6;
  localparam int CONSUMED_PER_ROUND = 8;
  bit [31:0] broadcast_data[int];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_broadcast_release", test_env, test_apb);
  endfunction

  // Vendor_Defined Type 1 message with one data DW, tagged in its last header
  // DW above the two low bits, which the packing clears
  function pza_tlp vendor_message(bit [2:0] routing, int tag, bit [31:0] data);
    bit [31:0] payload[$];
    pza_tlp tlp;
    payload.push_back(data);
    tlp = pza_tlp::message(routing, VENDOR_DEFINED_TYPE1, root_id, payload);
    tlp.address = {16'h0000, MESSAGE_VENDOR, 30'(tag), 2'b00};
    return tlp;
  endfunction

  // Send a broadcast and then the consumed messages, all queued at once so the
  // root puts them on the wire back to back
  task send_round(int round, int consumed);
    bit [31:0] data = $urandom();
    broadcast_data[round] = data;
    env.partners[0].send(vendor_message(3'b011, round, data));
    for (int i = 0; i < consumed; i++)
      env.partners[0].send(vendor_message(
                           3'b100, 32'h10000 + CONSUMED_PER_ROUND * round + i, ~data ^ 32'(i)));
  endtask

  // Every downstream port must hold exactly one copy of each broadcast, with its own data
  function void check_copies();
    int last = env.model.num_active() - 1;
    int wrong = 0;
    for (int p = 1; p <= last; p++) begin
      int seen[int];
      foreach (env.agents[p].messages[i]) begin
        pza_tlp tlp = env.agents[p].messages[i];
        int tag;
        if (tlp.msg_code != VENDOR_DEFINED_TYPE1) continue;
        tag = int'(tlp.address[31:2]);
        if (tlp.kind[2:0] != 3'b011 || !broadcast_data.exists(tag)) begin
          env.fail($sformatf("port %0d received %s, which no broadcast sent", p, tlp.describe()));
          wrong++;
          continue;
        end
        if (seen.exists(tag)) seen[tag]++;
        else seen[tag] = 1;
        if (tlp.payload.size() != 1 || tlp.payload[0] != broadcast_data[tag]) begin
          env.fail($sformatf(
                   "port %0d received broadcast %0d with data %08x, %08x was sent",
                   p,
                   tag,
                   tlp.payload.size() > 0 ? tlp.payload[0] : 32'h0,
                   broadcast_data[tag]
                   ));
          wrong++;
        end
      end
      foreach (broadcast_data[tag])
      if (!seen.exists(tag) || seen[tag] != 1) begin
        env.fail($sformatf(
                 "port %0d received %0d copies of broadcast %0d",
                 p,
                 seen.exists(
                     tag
                 ) ? seen[tag] : 0,
                 tag
                 ));
        wrong++;
      end
    end
    progress($sformatf(
             "%0d broadcasts to %0d ports, %0d copies wrong or missing",
             broadcast_data.size(),
             last,
             wrong
             ));
  endfunction

  task run();
    bit up;

    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);
    for (int p = 0; p < 9; p++) env.agents[p].messages.delete();

    begin_case($sformatf(
               "%0d broadcasts, each followed by %0d consumed messages", ROUNDS, CONSUMED_PER_ROUND
               ));
    for (int round = 0; round < ROUNDS; round++) begin
      send_round(round, CONSUMED_PER_ROUND);
      env.drain(5000);
    end

    begin_case("broadcasts followed by one and by seven consumed messages");
    send_round(ROUNDS, 1);
    env.drain(5000);
    send_round(ROUNDS + 1, 7);
    env.drain(5000);

    begin_case("broadcasts and consumed messages streamed without a pause");
    for (int round = ROUNDS + 2; round < 2 * ROUNDS + 2; round++)
      send_round(round, CONSUMED_PER_ROUND);
    env.drain(20000);

    check_copies();
  endtask
endclass
