// Core and APB resets, alone and in mid-traffic

class tb_resets extends pza_test_base;
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] STRAP = 12'h004;
  localparam bit [11:0] TRACKER_TIMEOUT = 12'h010;
  localparam bit [11:0] P2P_MASK = 12'h0C0;
  localparam bit [11:0] UNMAPPED = 12'h01C;
  bit hold_traffic;
  bit port_held;
  pza_tlp late_writes[$];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_resets", test_env, test_apb);
  endfunction

  task check_register(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    bit slave_error;
    apb.read(address, value, slave_error);
    if (slave_error || value != expected)
      env.fail($sformatf(
               "%s reads %08x (PSLVERR %0d), expected %08x", what, value, slave_error, expected));
  endtask

  task traffic(int count);
    for (int i = 0; i < count; i++) begin
      while (env.partners[0].tx_queue.size() > 8 || env.partners[1].tx_queue.size() > 8 ||
             hold_traffic)
      env.wait_cycles(1);
      void'(env.agents[0].write(port_memory_base(1 + i % 2) + 64'(64 * i), 16));
      void'(env.agents[0].read(port_memory_base(1 + i % 2) + 64'(64 * i), 16));
      void'(env.agents[1].write(64'h1000_0000 + 64'(64 * i), 16));
    end
  endtask

  // Peer-to-peer writes from port 2 to port 1, noting those sent while the port is held
  task peer_writes(int count);
    for (int i = 0; i < count; i++) begin
      pza_tlp tlp;
      while (env.partners[2].tx_queue.size() > 8 || hold_traffic) env.wait_cycles(1);
      tlp = env.agents[2].write(port_memory_base(1) + 64'h0010_0000 + 64'(64 * i), 16);
      if (port_held) late_writes.push_back(tlp);
      env.wait_cycles(4);
    end
  endtask

  // Send a configuration write to bridge p and, right behind it, a memory read through the port
  task write_then_read(int p, bit [11:0] offset, bit [31:0] value, bit [3:0] byte_enable,
                       output bit [2:0] write_status, output bit [2:0] read_status);
    pza_tlp write_request, read_request, completion;
    env.agents[0].completions.delete();
    write_request = pza_tlp::cfg_request(
        1,
        1,
        bridge_target(
            p
        ),
        offset,
        pza_ref_model::byte_swap(
            value
        ),
        byte_enable,
        root_id,
        env.agents[0].allocate_tag()
    );
    env.agents[0].request(write_request);
    read_request = env.agents[0].read(port_memory_base(p) + 64'h0020_0000, 16);
    env.wait_completion(env.agents[0], write_request, 5000, completion);
    write_status = completion == null ? 3'b111 : completion.status;
    env.wait_completion(env.agents[0], read_request, 5000, completion);
    read_status = completion == null ? 3'b111 : completion.status;
  endtask

  // DL_Down of port 1 alone in mid-traffic; its first TLP after DL_Active must pass
  task link_down_alone();
    bit [31:0] value;
    pza_tlp first;
    progress("DL_Down of port 1 alone in mid-traffic");
    fork
      traffic(60);
      begin
        env.wait_cycles(200);
        // Hold the link down past the port-down handling, so port-down ends at DL_Active
        env.hold_link_down[1] = 1;
        env.wait_cycles(1500);
        first = env.agents[1].write(64'h1000_0000 + 64'h0080_0000, 16);
        env.hold_link_down[1] = 0;
      end
    join
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(1);
    env.drain(40000);
    if (!env.agents[0].memory.exists(
            first.address
        ) || env.agents[0].memory[first.address] != first.payload[0])
      env.fail("the first write of port 1 after its DL_Down did not reach the root");
    progress("bridge 1 keeps its registers through the DL_Down");
    for (int r = 6; r < 12; r++) config_read(1, bridge_target(1), 12'(4 * r), value);
  endtask

  // Secondary Bus Reset or Link Disable of bridge 1 alone, while port 2 writes to port 1
  task port_reset_alone(string what, bit [11:0] offset, bit [31:0] set_value,
                        bit [3:0] byte_enable);
    bit [31:0] ignored;
    bit [2:0] write_status, read_status;
    int arrived = 0;

    progress($sformatf("%s of bridge 1 alone, while port 2 writes to port 1", what));
    fork
      traffic(60);
      peer_writes(150);
      begin
        bit [2:0] status;
        env.wait_cycles(200);

        // Hold other traffic while the write is in flight, because the model applies it when sent
        hold_traffic = 1;
        env.wait_cycles(100);
        config_access(1, 1, bridge_target(1), offset, set_value, ignored, status, byte_enable);
        if (status != 0) env.fail($sformatf("setting %s completed with status %0d", what, status));
        port_held = 1;
        hold_traffic = 0;
        env.wait_cycles(300);
        port_held = 0;
        write_then_read(1, offset, 32'h0, byte_enable, write_status, read_status);
        progress($sformatf(
                 "%s cleared; the read right behind it completed with status %0d", what, read_status
                 ));
        if (write_status != 0)
          env.fail($sformatf("clearing %s completed with status %0d", what, write_status));
        if (read_status != 3'b001)
          env.fail($sformatf(
                   "the first read to port 1 after %s ended completed with status %0d, expected UR",
                   what,
                   read_status
                   ));
      end
    join
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(1);
    env.drain(40000);

    // Writes routed while the port was down are drained, never delivered later
    foreach (late_writes[i])
      if (env.agents[1].memory.exists(
              late_writes[i].address
          ) && env.agents[1].memory[late_writes[i].address] == late_writes[i].payload[0])
        arrived++;
    progress($sformatf(
             "%0d peer-to-peer writes sent while %s was set, %0d delivered",
             late_writes.size(),
             what,
             arrived
             ));
    if (late_writes.size() == 0)
      env.fail($sformatf("no peer-to-peer write was sent while %s was set", what));
    if (arrived > 0)
      env.fail($sformatf("%0d writes sent while %s was set reached port 1", arrived, what));
    late_writes.delete();
    config_read(1, bridge_target(1), offset, ignored);
  endtask

  // DL_Down of the upstream port alone: bridges return to their reset values
  task upstream_down_alone();
    bit [31:0] expected;
    pza_tlp request, completion;
    progress("DL_Down of the upstream port alone in mid-traffic");
    fork
      traffic(1000);
      env.wait_cycles(300);
    join_any
    disable fork;
    env.link_dropped(0);
    env.model.reset();
    env.wait_cycles(200);

    // Queue the first access before the link returns, so it goes out in its first cycle
    expected = env.model.bridge[0].read('h18 / 4);
    env.agents[0].completions.delete();
    request = pza_tlp::cfg_request(0, 0, bridge_target(0), 12'h018, 0, 4'hF, root_id,
                                   env.agents[0].allocate_tag());
    env.agents[0].request(request);
    env.partners[0].set_link(1);
    env.wait_completion(env.agents[0], request, 5000, completion);
    if (completion == null || completion.status != 0)
      env.fail(
          "the first configuration read after the upstream DL_Down got no successful completion");
    else if (pza_ref_model::byte_swap(completion.payload[0]) != expected)
      env.fail($sformatf(
               "bus numbers read %08x after the upstream DL_Down, reset value %08x",
               pza_ref_model::byte_swap(
                   completion.payload[0]
               ),
               expected
               ));
    env.wait_link_active(20000);
    env.wait_cycles(200);
    for (int p = 0; p < 9; p++) if (env.model.active(p)) env.port_settled(p);
    env.drain(40000);
    enumerate();
    traffic(40);
    env.drain(40000);
  endtask

  task run();
    bit up;
    bit [31:0] value;
    bit slave_error;
    bit [31:0] active_bits = 0;

    for (int p = 0; p < 9; p++) if (env.model.active(p)) active_bits[16+p] = 1;
    progress("APB registers after reset, and an unmapped address");
    check_register(ID, 32'h505A_0100, "ID");
    check_register(STRAP, active_bits | 32'(env.lane_mode), "STRAP");
    check_register(TRACKER_TIMEOUT, 32'h0000_FFFF, "TRACKER_TIMEOUT");
    check_register(P2P_MASK + 12'd4, 32'h0000_01FF, "P2P_MASK[1]");
    apb.read(UNMAPPED, value, slave_error);
    if (!slave_error || value != 0)
      env.fail($sformatf("unmapped read gives %08x without PSLVERR", value));
    apb.write(TRACKER_TIMEOUT, 32'h0000_1234, slave_error);
    check_register(TRACKER_TIMEOUT, 32'h0000_1234, "TRACKER_TIMEOUT after a write");

    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress("APB reset alone in mid-traffic: traffic and registers are untouched");
    fork
      traffic(100);
      begin
        env.wait_cycles(300);
        env.apb_reset_request = 1;
        env.wait_cycles(60);
        env.apb_reset_request = 0;
        // Start the access on the first pclk edge after presetn rises
        @(negedge apb.bus.pclk);
        check_register(TRACKER_TIMEOUT, 32'h0000_1234,
                       "TRACKER_TIMEOUT in the first access after an APB reset");
      end
    join
    env.drain(40000);

    link_down_alone();
    port_reset_alone("Secondary Bus Reset", 12'h03C, 32'h0040_0000, 4'b1100);
    port_reset_alone("Link Disable", 12'h058, 32'h0000_0010, 4'b0011);
    upstream_down_alone();

    progress("core reset in mid-traffic; APB accesses during it end with PSLVERR");
    fork
      traffic(100);
      begin
        env.wait_cycles(400);
        env.core_reset_begin();
      end
    join_any
    disable fork;
    env.wait_cycles(30);
    apb.read(ID, value, slave_error);
    if (!slave_error || value != 0)
      env.fail($sformatf("APB read during core reset gives %08x, PSLVERR %0d", value, slave_error));
    env.core_reset_request = 0;

    // Until the release has crossed into pclk an access may still end with PSLVERR, and then reads zero
    progress("first APB access after the core reset, then the registers are back at reset values");
    apb.read(ID, value, slave_error);
    if (slave_error ? value != 0 : value != 32'h505A_0100)
      env.fail($sformatf(
               "first APB read after the core reset gives %08x with PSLVERR %0d", value, slave_error
               ));
    check_register(ID, 32'h505A_0100, "ID after the core reset");
    check_register(TRACKER_TIMEOUT, 32'h0000_FFFF, "TRACKER_TIMEOUT after the core reset");
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    traffic(100);
    env.drain(40000);
  endtask
endclass
