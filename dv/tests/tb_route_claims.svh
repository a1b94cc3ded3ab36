// Downstream claims outside the upstream windows

class tb_route_claims extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_route_claims", test_env, test_apb);
  endfunction

  // Send one TLP after checking that the model routes it to the port the case needs
  task send_case(string label, int ingress, pza_tlp tlp, string reason, int egress);
    pza_route route = env.model.route(ingress, tlp.copy());
    if (route.reason != reason || route.outcome != OUT_PORT || route.egress != egress)
      env.fail($sformatf(
               "case %s: the model routes %s as '%s', the case needs '%s' to port %0d",
               label,
               tlp.describe(),
               route.reason,
               reason,
               egress
               ));
    if (tlp.is_posted() || tlp.is_cpl()) env.partners[ingress].send(tlp);
    else env.agents[ingress].request(tlp);
    progress($sformatf("%s sent from port %0d", label, ingress));
    env.wait_cycles(8);
  endtask

  function pza_tlp address_message(int ingress, bit [63:0] address);
    pza_tlp tlp = pza_tlp::message(3'b001, 8'h7F, env.agents[ingress].requester(), '{});
    tlp.address = address;
    return tlp;
  endfunction

  function pza_tlp id_message(int ingress, bit [15:0] target);
    pza_tlp tlp = pza_tlp::message(3'b010, 8'h7F, env.agents[ingress].requester(), '{});
    tlp.completer_id = target;
    return tlp;
  endfunction

  function pza_tlp io_read(int ingress, bit [63:0] address);
    pza_agent agent = env.agents[ingress];
    pza_tlp   tlp = pza_tlp::mem_read(address, 1, agent.requester(), agent.allocate_tag());
    tlp.kind = 5'b00010;
    return tlp;
  endfunction

  function pza_tlp memory_write(int ingress, bit [63:0] address, int dws);
    bit [31:0] data[$];
    for (int i = 0; i < dws; i++) data.push_back($urandom());
    return pza_tlp::mem_write(address, data, env.agents[ingress].requester());
  endfunction

  function pza_tlp memory_read(int ingress, bit [63:0] address, int dws);
    return pza_tlp::mem_read(address, dws, env.agents[ingress].requester(),
                             env.agents[ingress].allocate_tag());
  endfunction

  task run();
    bit up;

    set_partner_credits(16, 128, 16, 128);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("memory, prefetchable and I/O windows outside the upstream bridge's");
    config_write(0, bridge_target(0), 12'h020, {12'h8FF, 4'h0, 12'h830, 4'h0});
    config_write(0, bridge_target(0), 12'h024, {12'h7FF, 4'h0, 12'h300, 4'h0});
    config_write(0, bridge_target(0), 12'h01C, {16'h0000, 8'h60, 8'h50});
    config_write(1, bridge_target(2), 12'h01C, {16'h0000, 8'h20, 8'h20});
    env.drain(5000);
    send_case("MWr into the memory window of port 2", 1, memory_write(1, 64'h8100_0100, 8),
              "peer-to-peer", 2);
    send_case("Msg by address into the memory window of port 2", 1, address_message(1, 64'h8100_0100
              ), "peer-to-peer", 2);
    send_case("MWr into the prefetchable window of port 2", 1, memory_write(
              1, port_prefetch_base(2) + 64'h200, 16), "peer-to-peer", 2);
    send_case("IORd into the I/O window of port 2", 1, io_read(1, 64'h0000_2010), "peer-to-peer",
              2);
    send_case("MRd into the memory window of port 1", 2, memory_read(2, 64'h8000_0040, 4),
              "peer-to-peer", 1);
    env.drain(20000);

    begin_case("bus range of port 2 outside the upstream bridge's");
    config_write(1, bridge_target(2), 12'h018, {8'd0, 8'hAF, 8'hA0, internal_bus});
    env.drain(5000);
    env.agents[2].id = 16'hA300;
    send_case("Msg by ID to bus 0xA3", 1, id_message(1, 16'hA300), "by ID to a peer", 2);
    send_case("MRd from bus 0xA3 into the memory window of port 1", 2, memory_read(
              2, 64'h8000_0080, 8), "peer-to-peer", 1);
    env.drain(20000);

    begin_case("a bridge at Secondary Bus Number 0 claims no bus");
    config_write(1, bridge_target(2), 12'h018, {8'd0, 8'h00, 8'h00, internal_bus});
    env.drain(5000);
    send_case("Msg by ID to bus 0", 1, id_message(1, 16'h0000), "by ID upstream", 0);
    env.drain(20000);

    begin_case("overlapping windows, the lowest-numbered port decides");
    config_write(1, bridge_target(1), 12'h020, {12'h81F, 4'h0, 12'h800, 4'h0});
    env.drain(5000);
    send_case("MWr from port 2 into the windows of ports 1 and 2", 2, memory_write(
              2, 64'h8100_0400, 4), "peer-to-peer", 1);
    env.drain(20000);
  endtask
endclass
