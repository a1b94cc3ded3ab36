// Every TLP kind in every window and bus case

// Each case is routed by the reference model before it is sent, and the test fails unless the
// model names the case it was built for; the scoreboard then checks what the switch did with it.
class tb_routing extends pza_test_base;
  int cases;
  int mismatches;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_routing", test_env, test_apb);
  endfunction

  function bit [63:0] root_memory(int i);
    return 64'h1000_0000 + 64'(64 * i);
  endfunction

  function bit [63:0] io_base(int p);
    return 64'h1000 * 64'(p);
  endfunction

  // Send one TLP after checking that the model routes it as the case says
  task send_case(string label, int ingress, pza_tlp tlp, string reason, int egress = -1);
    pza_route route = env.model.route(ingress, tlp);
    string outcome = route.outcome == OUT_PORT ? $sformatf(
        "port %0d", route.egress
    ) : route.outcome.name();
    cases++;
    if (route.reason != reason || (egress >= 0 && (route.outcome != OUT_PORT || route.egress != egress)))
    begin
      mismatches++;
      env.fail($sformatf(
               "case %s: the model routes %s as '%s' to %s, the case needs '%s'%s",
               label,
               tlp.describe(),
               route.reason,
               outcome,
               reason,
               egress >= 0 ? $sformatf(
                   " to port %0d", egress
               ) : ""
               ));
    end
    if (tlp.is_posted() || tlp.is_cpl()) env.partners[ingress].send(tlp);
    else env.agents[ingress].request(tlp);
    env.wait_cycles(4);
  endtask

  function pza_tlp io_request(int ingress, bit write, bit [63:0] address);
    pza_agent agent = env.agents[ingress];
    pza_tlp   tlp = pza_tlp::mem_read(address, 1, agent.requester(), agent.allocate_tag());
    tlp.kind = 5'b00010;
    if (write) begin
      tlp.fmt = 3'b010;
      tlp.payload.push_back($urandom());
    end
    return tlp;
  endfunction

  // FetchAdd, Swap or CAS with a 32-bit operand
  function pza_tlp atomic_request(int ingress, bit [4:0] kind, bit [63:0] address);
    pza_agent agent = env.agents[ingress];
    pza_tlp   tlp = pza_tlp::mem_read(address, 1, agent.requester(), agent.allocate_tag());
    tlp.kind = kind;
    tlp.fmt  = address[63:32] != 0 ? 3'b011 : 3'b010;
    tlp.payload.push_back($urandom());
    if (kind == 5'b01110) begin
      tlp.payload.push_back($urandom());
      tlp.length  = 2;
      tlp.last_be = 4'hF;
    end
    return tlp;
  endfunction

  function pza_tlp address_message(int ingress, bit [63:0] address);
    pza_tlp tlp = pza_tlp::message(3'b001, 8'h7F, env.agents[ingress].requester(), '{});
    tlp.address = address;
    return tlp;
  endfunction

  function pza_tlp read_request(int ingress, bit [63:0] address, int dws);
    pza_agent agent = env.agents[ingress];
    return pza_tlp::mem_read(address, dws, agent.requester(), agent.allocate_tag());
  endfunction

  function pza_tlp write_request(int ingress, bit [63:0] address, int dws);
    bit [31:0] data[$];
    for (int i = 0; i < dws; i++) data.push_back($urandom());
    return pza_tlp::mem_write(address, data, env.agents[ingress].requester());
  endfunction

  function pza_tlp config_read_request(bit type1, bit [15:0] target, bit [11:0] offset);
    return pza_tlp::cfg_request(0, type1, target, offset, 0, 4'hF, root_id,
                                env.agents[0].allocate_tag());
  endfunction

  function pza_tlp id_message(int ingress, bit [15:0] target);
    pza_tlp tlp = pza_tlp::message(3'b010, 8'h7F, env.agents[ingress].requester(), '{$urandom()});
    tlp.completer_id = target;
    return tlp;
  endfunction

  task run();
    bit up;
    bit [15:0] port1_bus = {port_bus(1), 8'h00};
    bit [15:0] port2_bus = {port_bus(2), 8'h00};

    set_partner_credits(8, 64, 8, 64);
    set_ack_delay(0, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;

    // Open I/O windows: the upstream bridge claims 0x1000 to 0x3FFF, port p claims 0xp000
    progress("I/O windows on the upstream bridge and ports 1 and 2");
    config_write(0, bridge_target(0), 12'h01C, 32'h0000_3010);
    config_write(0, bridge_target(0), 12'h030, 32'h0000_0000);
    for (int p = 1; p <= 2; p++) begin
      config_write(1, bridge_target(p), 12'h01C, {16'h0000, 4'(p), 4'h0, 4'(p), 4'h0});
      config_write(1, bridge_target(p), 12'h030, 32'h0000_0000);
    end
    env.drain(20000);

    progress("from the root: memory, prefetchable, I/O, locked and unclaimed requests");
    for (int p = 1; p <= 2; p++) begin
      send_case($sformatf("MWr32 window %0d", p), 0, write_request(0, port_memory_base(p), 4),
                "address routed downstream", p);
      send_case($sformatf("MRd32 window %0d", p), 0, read_request(0, port_memory_base(p) + 64, 4),
                "address routed downstream", p);
      send_case($sformatf("MWr64 prefetchable %0d", p), 0, write_request(
                0, port_prefetch_base(p) + 64'h100, 8), "address routed downstream", p);
      send_case($sformatf("MRd64 prefetchable %0d", p), 0, read_request(
                0, port_prefetch_base(p) + 64'h200, 8), "address routed downstream", p);
      send_case($sformatf("IOWr window %0d", p), 0, io_request(0, 1, io_base(p) + 64'h10),
                "address routed downstream", p);
      send_case($sformatf("IORd window %0d", p), 0, io_request(0, 0, io_base(p) + 64'h10),
                "address routed downstream", p);
    end
    send_case("MRd32 outside every window", 0, read_request(0, 64'h9000_0000, 4),
              "not claimed by the upstream bridge and a downstream bridge");
    send_case("MWr32 outside every window", 0, write_request(0, 64'h9000_0040, 4),
              "not claimed by the upstream bridge and a downstream bridge");
    send_case("MRd64 outside every window", 0, read_request(0, 64'h0000_0050_0000_0000, 4),
              "not claimed by the upstream bridge and a downstream bridge");
    send_case("IORd outside every window", 0, io_request(0, 0, 64'h0000_8000),
              "not claimed by the upstream bridge and a downstream bridge");
    send_case("IOWr in the upstream window only", 0, io_request(0, 1, 64'h0000_3800),
              "not claimed by the upstream bridge and a downstream bridge");
    begin
      pza_tlp locked = read_request(0, port_memory_base(1) + 64'h300, 1);
      locked.kind = 5'b00001;
      send_case("MRdLk", 0, locked, "locked or atomic request");
    end
    send_case("FetchAdd", 0, atomic_request(0, 5'b01100, port_memory_base(1) + 64'h340),
              "locked or atomic request");
    send_case("Swap", 0, atomic_request(0, 5'b01101, port_prefetch_base(2) + 64'h340),
              "locked or atomic request");
    send_case("CAS", 0, atomic_request(0, 5'b01110, port_memory_base(2) + 64'h380),
              "locked or atomic request");
    send_case("Msg by address to window 2", 0, address_message(0, port_memory_base(2) + 64'h3C0),
              "address routed downstream", 2);
    env.drain(20000);

    progress("from the root: Memory and I/O Space Enable of port 2 cleared in turn");
    config_write(1, bridge_target(2), 12'h004, 32'h0000_0005);
    send_case("MWr32 Memory Space Enable clear", 0, write_request(
              0, port_memory_base(2) + 64'h500, 4), "Command enable clear");
    send_case("MRd64 Memory Space Enable clear", 0, read_request(
              0, port_prefetch_base(2) + 64'h500, 4), "Command enable clear");
    send_case("IORd Memory Space Enable clear", 0, io_request(0, 0, io_base(2) + 64'h30),
              "address routed downstream", 2);
    send_case("Msg by address Memory Space Enable clear", 0, address_message(
              0, port_memory_base(2) + 64'h540), "address routed downstream", 2);
    config_write(1, bridge_target(2), 12'h004, 32'h0000_0006);
    send_case("IOWr I/O Space Enable clear", 0, io_request(0, 1, io_base(2) + 64'h30),
              "Command enable clear");
    send_case("MRd32 I/O Space Enable clear", 0, read_request(0, port_memory_base(2) + 64'h580, 4),
              "address routed downstream", 2);
    config_write(1, bridge_target(2), 12'h004, 32'h0000_0007);
    env.drain(20000);

    progress("from the root: configuration by bus number");
    send_case("CfgRd0 upstream bridge", 0, config_read_request(0, bridge_target(0), 12'h000),
              "register 000 of bridge 0");
    send_case("CfgRd1 downstream bridge", 0, config_read_request(1, bridge_target(2), 12'h008),
              "register 008 of bridge 2");
    send_case("CfgRd1 internal bus, no bridge", 0, config_read_request(
              1, {internal_bus, 5'd7, 3'd0}, 12'h000), "no bridge at that device");
    send_case("CfgRd1 internal bus, function 1", 0, config_read_request(
              1, {internal_bus, 5'd0, 3'd1}, 12'h000), "no bridge at that device");
    for (int p = 1; p <= 2; p++) begin
      send_case($sformatf("CfgRd1 secondary bus %0d", p), 0, config_read_request(
                1, {port_bus(p), 8'h00}, 12'h000), "Type 1 converted to Type 0", p);
      send_case($sformatf("CfgWr1 secondary bus %0d", p), 0, pza_tlp::cfg_request(
                1,
                1,
                {
                  port_bus(p), 8'h00
                },
                12'h010,
                32'h1234_5678,
                4'hF,
                root_id,
                env.agents[0].allocate_tag()
                ), "Type 1 converted to Type 0", p);
      send_case($sformatf("CfgRd1 device number rule %0d", p), 0, config_read_request(
                1, {port_bus(p), 5'd3, 3'd0}, 12'h000), "device number rule");
      send_case($sformatf("CfgRd1 subordinate bus %0d", p), 0, config_read_request(
                1, {8'(port_bus(p) + 2), 8'h00}, 12'h000), "Type 1 forwarded", p);
    end
    send_case("CfgRd1 bus outside the switch", 0, config_read_request(1, 16'hF000, 12'h000),
              "bus outside the upstream range");
    send_case("CfgRd1 bus in range, claimed by nobody", 0, config_read_request(
              1, {8'(port_bus(8) + 1), 8'h00}, 12'h000), "bus claimed by no downstream bridge");
    env.drain(20000);

    progress("from the root: messages by ID, broadcast, local and to the root");
    send_case("Msg by ID to port 1", 0, id_message(0, port1_bus), "by ID downstream", 1);
    send_case("Msg by ID below port 2", 0, id_message(0, {8'(port_bus(2) + 1), 8'h00}),
              "by ID downstream", 2);
    send_case("Msg by ID to the internal bus", 0, id_message(0, {internal_bus, 8'h08}),
              "message to the internal bus");
    send_case("Msg by ID claimed by nobody", 0, id_message(0, 16'hF000),
              "message by ID claimed by nobody");
    send_case("Msg broadcast", 0, pza_tlp::message(3'b011, 8'h7F, root_id, '{32'h1}), "broadcast");
    send_case("Msg local", 0, pza_tlp::message(3'b100, 8'h7F, root_id, '{}), "local message");
    send_case("Msg local Vendor_Defined Type 0", 0, pza_tlp::message(3'b100, 8'h7E, root_id, '{}),
              "local Vendor_Defined Type 0");
    send_case("Msg to the root from the root", 0, pza_tlp::message(3'b000, 8'h7F, root_id, '{}),
              "message to the root from the root");
    env.drain(20000);

    progress("from port 1: upstream, peer-to-peer, own window and unclaimed requests");
    send_case("MWr32 upstream", 1, write_request(1, root_memory(1), 4), "address routed upstream",
              0);
    send_case("MRd32 upstream", 1, read_request(1, root_memory(2), 4), "address routed upstream",
              0);
    send_case("MWr64 upstream", 1, write_request(1, 64'h0000_0060_0000_0000, 4),
              "address routed upstream", 0);
    send_case("MRd64 upstream", 1, read_request(1, 64'h0000_0060_0000_0100, 4),
              "address routed upstream", 0);
    send_case("MWr32 peer", 1, write_request(1, port_memory_base(2) + 64'h400, 4), "peer-to-peer",
              2);
    send_case("MRd32 peer", 1, read_request(1, port_memory_base(2) + 64'h440, 4), "peer-to-peer",
              2);
    send_case("MWr64 peer prefetchable", 1, write_request(1, port_prefetch_base(2) + 64'h400, 4),
              "peer-to-peer", 2);
    send_case("MRd64 peer prefetchable", 1, read_request(1, port_prefetch_base(2) + 64'h440, 4),
              "peer-to-peer", 2);
    send_case("MRd32 own window", 1, read_request(1, port_memory_base(1) + 64'h480, 4),
              "claimed by its own bridge");
    send_case("MWr64 own prefetchable window", 1, write_request(
              1, port_prefetch_base(1) + 64'h480, 4), "claimed by its own bridge");
    send_case("MRd32 upstream window, claimed by nobody", 1, read_request(1, 64'h8300_0000, 4),
              "upstream window, claimed by nobody");
    send_case("IOWr upstream", 1, io_request(1, 1, 64'h0000_A000), "address routed upstream", 0);
    send_case("IORd upstream", 1, io_request(1, 0, 64'h0000_A000), "address routed upstream", 0);
    send_case("IOWr peer", 1, io_request(1, 1, io_base(2) + 64'h20), "peer-to-peer", 2);
    send_case("IORd peer", 1, io_request(1, 0, io_base(2) + 64'h20), "peer-to-peer", 2);
    send_case("IORd own window", 1, io_request(1, 0, io_base(1) + 64'h20),
              "claimed by its own bridge");
    send_case("IOWr upstream window, claimed by nobody", 1, io_request(1, 1, 64'h0000_3800),
              "upstream window, claimed by nobody");
    send_case("FetchAdd upstream", 1, atomic_request(1, 5'b01100, root_memory(8)),
              "locked or atomic request");
    send_case("CAS peer", 1, atomic_request(1, 5'b01110, port_memory_base(2) + 64'h600),
              "locked or atomic request");
    send_case("Msg by address upstream", 1, address_message(1, root_memory(9)),
              "address routed upstream", 0);
    send_case("Msg by address to a peer", 1, address_message(1, port_memory_base(2) + 64'h640),
              "peer-to-peer", 2);
    send_case("CfgRd0 from a downstream port", 1, pza_tlp::cfg_request(
              0,
              0,
              bridge_target(
                  0
              ),
              12'h000,
              0,
              4'hF,
              env.agents[1].requester(),
              env.agents[1].allocate_tag()
              ), "configuration request on a downstream port");
    env.drain(20000);

    progress("from port 1: Bus Master Enable of port 1 cleared");
    config_write(1, bridge_target(1), 12'h004, 32'h0000_0003);
    send_case("MWr32 upstream, Bus Master Enable clear", 1, write_request(1, root_memory(10), 4),
              "Bus Master Enable clear");
    send_case("MRd32 upstream, Bus Master Enable clear", 1, read_request(1, root_memory(11), 4),
              "Bus Master Enable clear");
    send_case("MWr32 peer, Bus Master Enable clear", 1, write_request(
              1, port_memory_base(2) + 64'h680, 4), "peer-to-peer mask or enables");
    send_case("Msg by address upstream, Bus Master Enable clear", 1, address_message(
              1, root_memory(12)), "address routed upstream", 0);
    config_write(1, bridge_target(1), 12'h004, 32'h0000_0007);
    env.drain(20000);

    progress("from port 1: messages and completions by ID");
    send_case("Msg to the root", 1, pza_tlp::message(3'b000, 8'h7F, env.agents[1].requester(), '{}),
              "message to the root", 0);
    send_case("Msg by ID to a peer", 1, id_message(1, port2_bus), "by ID to a peer", 2);
    send_case("Msg by ID upstream", 1, id_message(1, 16'h0000), "by ID upstream", 0);
    send_case("Msg by ID to its own bus", 1, id_message(1, port1_bus),
              "by ID back to its own port");
    send_case("Msg by ID to the internal bus", 1, id_message(1, {internal_bus, 8'h00}),
              "message to the internal bus");
    send_case("Msg broadcast from a downstream port", 1, pza_tlp::message(
              3'b011, 8'h7F, env.agents[1].requester(), '{}), "broadcast from a downstream port");
    send_case("Msg local from a downstream port", 1, pza_tlp::message(
              3'b100, 8'h7F, env.agents[1].requester(), '{}), "local message");
    begin
      pza_tlp request = read_request(0, 0, 1);
      pza_tlp stray;
      request.requester_id = {internal_bus, 8'h00};
      stray = pza_tlp::completion(request, env.agents[1].requester(), 3'b000, 12'd4, 7'd0, '{1});
      send_case("CplD to the internal bus", 1, stray, "completion to the internal bus");
      request.requester_id = {8'(port_bus(8) + 1), 8'h00};
      stray = pza_tlp::completion(request, env.agents[1].requester(), 3'b000, 12'd4, 7'd0, '{1});
      send_case("CplD to an unclaimed bus of the upstream bridge", 1, stray,
                "bus of the upstream bridge, claimed by nobody");
      request.requester_id = 16'hF000;
      stray = pza_tlp::completion(request, root_id, 3'b000, 12'd4, 7'd0, '{1});
      send_case("CplD from the root to nobody", 0, stray, "unexpected completion");
      request.requester_id = port2_bus;
      stray = pza_tlp::completion(request, root_id, 3'b000, 12'd4, 7'd0, '{});
      stray.kind = 5'b01011;
      send_case("CplLk", 0, stray, "locked completion");
    end
    env.drain(20000);

    progress("completions by ID: root to ports, ports to the root and to a peer");
    for (int i = 0; i < 4; i++) begin
      void'(env.agents[1].read(root_memory(100 + i), 8));
      void'(env.agents[2].read(root_memory(200 + i), 1));
      void'(env.agents[0].read(port_memory_base(1) + 64'(64 * (40 + i)), 8));
      void'(env.agents[2].read(port_memory_base(1) + 64'(64 * (60 + i)), 2));
      void'(env.agents[0].read(port_memory_base(2) + 64'(64 * (40 + i)), 4));
    end
    env.drain(20000);
    check_completion_cases();

    progress($sformatf("%0d cases sent, %0d routed other than intended", cases, mismatches));
  endtask

  // Completions in both directions and between peers must have been routed by ID
  function void check_completion_cases();
    string keys[$] = '{"CplD 0>1", "CplD 0>2", "CplD 1>0", "CplD 1>2", "CplD 2>0", "Cpl 2>0"};
    foreach (keys[i])
    if (!env.scoreboard.covered.exists(keys[i])) env.fail($sformatf("no %s was routed", keys[i]));
  endfunction
endclass
