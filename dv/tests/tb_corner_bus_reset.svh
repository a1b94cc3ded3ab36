// Secondary Bus Reset of port 2 under peer-to-peer writes from port 1

class tb_corner_bus_reset extends pza_test_base;
  localparam bit [11:0] BRIDGE_CONTROL = 12'h03C;
  localparam int TARGET = 2;
  localparam int SOURCE = 1;
  localparam int QUEUED_WRITES = 12;
  localparam int LATE_WRITES = 8;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_corner_bus_reset", test_env, test_apb);
  endfunction

  function bit [63:0] peer_address(int i);
    return port_memory_base(TARGET) + 64'h10_0000 + 64'(64 * i);
  endfunction

  function bit delivered(pza_tlp tlp);
    pza_agent target = env.agents[TARGET];
    return target.memory.exists(tlp.address) && target.memory[tlp.address] == tlp.payload[0];
  endfunction

  // Send one TLP unless the model routes it other than the case says
  task send_checked(int ingress, pza_tlp tlp, string reason);
    pza_route route = env.model.route(ingress, tlp.copy());
    if (route.reason != reason) begin
      env.fail($sformatf(
               "the model routes %s from port %0d as '%s', the case needs '%s'",
               tlp.describe(),
               ingress,
               route.reason,
               reason
               ));
      return;
    end
    if (tlp.is_posted() || tlp.is_cpl()) env.partners[ingress].send(tlp);
    else env.agents[ingress].request(tlp);
    env.wait_cycles(8);
  endtask

  task run();
    bit up;
    bit [31:0] ignored;
    bit [2:0] status;
    int waited;
    int early_delivered = 0;
    int late_delivered = 0;
    pza_tlp queued[$];
    pza_tlp late[$];
    pza_tlp after[$];

    set_partner_credits(4, 16, 2, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("port 2 holds its posted credits while port 1 writes to it");
    env.partners[TARGET].hold_release[FC_P] = 1;
    for (int i = 0; i < QUEUED_WRITES; i++)
      queued.push_back(env.agents[SOURCE].write(peer_address(i), 16));
    env.wait_cycles(400);
    foreach (queued[i]) early_delivered += delivered(queued[i]);
    progress($sformatf(
             "%0d of %0d peer writes delivered before the reset", early_delivered, QUEUED_WRITES));
    if (early_delivered == QUEUED_WRITES) env.fail("no peer write was held in the switch");

    begin_case("root sets Secondary Bus Reset of bridge 2 with peer writes queued to it");
    config_access(1, 1, bridge_target(TARGET), BRIDGE_CONTROL, 32'h0040_0000, ignored, status,
                  4'b1100);
    if (status != 0)
      env.fail($sformatf("setting Secondary Bus Reset completed with status %0d", status));
    waited = 0;
    while (env.partners[TARGET].link_up && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[TARGET].link_up)
      env.fail("the link of port 2 stayed up 2,000 cycles after Secondary Bus Reset was set");
    env.partners[TARGET].hold_release[FC_P] = 0;
    progress($sformatf("link of port 2 down %0d cycles after the write completed", waited));

    begin_case("writes, completions and reads toward port 2 while it is in reset");
    for (int i = 0; i < LATE_WRITES; i++) begin
      pza_tlp write = pza_tlp::mem_write(
          peer_address(QUEUED_WRITES + i), '{$urandom(), $urandom()}, env.agents[SOURCE].requester()
      );
      late.push_back(write);
      send_checked(SOURCE, write, "egress port down");
    end
    send_checked(0, pza_tlp::mem_write(peer_address(40), '{$urandom()}, root_id),
                 "egress port down");
    begin
      pza_tlp request = pza_tlp::mem_read(0, 1, {port_bus(TARGET), 8'h00}, 10'h155);
      send_checked(0, pza_tlp::completion(request, root_id, 3'b000, 12'd4, 7'd0, '{$urandom()}),
                   "egress port down");
      request.requester_id = {8'(port_bus(TARGET) + 1), 8'h00};
      send_checked(SOURCE, pza_tlp::completion(
                   request, {port_bus(SOURCE), 8'h00}, 3'b000, 12'd4, 7'd0, '{}),
                   "egress port down");
    end
    send_checked(
        SOURCE, pza_tlp::mem_read(
        peer_address(41), 4, env.agents[SOURCE].requester(), env.agents[SOURCE].allocate_tag()),
        "egress port down");
    send_checked(0, pza_tlp::mem_read(peer_address(42), 4, root_id, env.agents[0].allocate_tag()),
                 "egress port down");
    env.drain(10000);

    begin_case("root clears Secondary Bus Reset and port 2 comes back");
    config_access(1, 1, bridge_target(TARGET), BRIDGE_CONTROL, 32'h0000_0000, ignored, status,
                  4'b1100);
    if (status != 0)
      env.fail($sformatf("clearing Secondary Bus Reset completed with status %0d", status));
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(TARGET);
    env.drain(20000);
    foreach (late[i]) late_delivered += delivered(late[i]);
    if (late_delivered > 0)
      env.fail($sformatf(
               "%0d writes sent while Secondary Bus Reset was set reached port 2", late_delivered));

    begin_case("peer writes reach port 2 again");
    for (int i = 0; i < 8; i++) after.push_back(env.agents[SOURCE].write(peer_address(60 + i), 16));
    env.drain(20000);
    foreach (after[i])
      if (!delivered(after[i])) env.fail($sformatf("%s did not reach port 2", after[i].describe()));
  endtask
endclass
