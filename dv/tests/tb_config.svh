// Configuration registers of every bridge

class tb_config extends pza_test_base;
  localparam bit [11:0] COUNT_BASE = 12'h400;
  int last_dw = 'h11C / 4;
  pza_counter_model counters = new();

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_config", test_env, test_apb);
  endfunction

  // Bits that would take a port down, retrain, leave D0 or raise interrupts
  function bit [31:0] hazard(int dw);
    case (dw * 4)
      'h03C:   return 32'h0040_0000;  // Secondary Bus Reset
      'h044:   return 32'h0000_0003;  // PowerState
      'h058:   return 32'h0000_0030;  // Link Disable, Retrain Link
      'h060:   return 32'h0000_143F;  // Slot event enables and Power Controller Control
      'h084:   return 32'h0001_0000;  // MSI Enable
      'h118:   return 32'h0000_0040;  // ECRC Generation Enable
      default: return 32'h0;
    endcase
  endfunction

  task check_read(int p, int dw, bit [31:0] value, string what);
    pza_bridge_cfg cfg = env.model.bridge[p];
    if (config_nowait) return;
    if (((value ^ cfg.read(dw)) & ~cfg.unknown[dw]) != 0)
      env.fail($sformatf(
               "bridge %0d register %03x %s reads %08x, the model has %08x (unpredicted %08x)",
               p,
               dw * 4,
               what,
               value,
               cfg.read(
                   dw
               ),
               cfg.unknown[dw]
               ));
  endtask

  // Bits where the specification departs from the cocotbext-pcie bridge on purpose
  function bit [31:0] deviation(int r);
    case (r)
      0: return 32'hFFFF_FFFF;  // IDs are parameters of the switch
      2: return 32'h0000_00FF;  // Revision ID
      3: return 32'h4000_0000;  // BIST is read-only
      14: return 32'h0000_0001;  // no Expansion ROM
      15: return 32'h001C_FF00;  // Interrupt Pin, ISA, VGA and VGA 16-bit decode
      default: return 32'h0;
    endcase
  endfunction

  // Compare the header of one bridge with the cocotbext-pcie reset values
  task check_vectors(int p);
    int side = p == 0 ? 0 : 1;
    bit [31:0] value;
    for (int r = 0; r < 16; r++) begin
      bit [31:0] skip = env.model.bridge[p].unknown[r] | deviation(r);
      config_read(p != 0, bridge_target(p), 12'(4 * r), value);
      if (((value ^ env.vectors.header_reset[side][r]) & ~skip) != 0)
        env.fail($sformatf(
                 "bridge %0d header register %0d reads %08x, the vectors give %08x (unpredicted %08x)",
                 p,
                 r,
                 value,
                 env.vectors.header_reset[side][r],
                 skip
                 ));
    end
  endtask

  // Write ones, then zeros, to one register, check both, then put back what it held
  task walk_register(int p, int dw);
    pza_bridge_cfg cfg = env.model.bridge[p];
    bit [31:0] original, value, pattern;
    int side = p == 0 ? 0 : 1;
    config_read(p != 0, bridge_target(p), 12'(4 * dw), original);
    for (int pass = 0; pass < 2; pass++) begin
      pattern = (pass == 0 ? 32'hFFFF_FFFF : 32'h0) & ~hazard(dw) | (original & hazard(dw));
      // Leave bits that clear on one alone, they are checked where traffic sets them
      pattern &= ~cfg.clear_on_one[dw];
      config_write(p != 0, bridge_target(p), 12'(4 * dw), pattern);
      config_read(p != 0, bridge_target(p), 12'(4 * dw), value);
      check_read(p, dw, value, pass == 0 ? "after writing ones" : "after writing zeros");
      if (dw < 16 && !config_nowait) begin
        bit [31:0] expected = (original & ~env.vectors.header_mask[side][dw]) | (pattern & env.vectors.header_mask[side][dw]);
        if (((value ^ expected) & ~cfg.unknown[dw] & ~cfg.clear_on_one[dw] & ~deviation(dw)) != 0)
          env.fail($sformatf(
                   "bridge %0d header register %0d reads %08x after writing %08x, the vector mask %08x gives %08x",
                   p,
                   dw,
                   value,
                   pattern,
                   env.vectors.header_mask[side][dw],
                   expected
                   ));
      end
    end
    config_write(p != 0, bridge_target(p), 12'(4 * dw), original & ~cfg.clear_on_one[dw]);
    config_read(p != 0, bridge_target(p), 12'(4 * dw), value);
    check_read(p, dw, value, "after the original value is written back");
  endtask

  // Type 1 requests to the secondary bus of port p and below it
  task conversion(int p);
    bit [31:0] value, ignored;
    bit [2:0] status;
    begin_case($sformatf("port %0d: Type 1 to Type 0 conversion and the device number rule", p));
    config_access(0, 1, {port_bus(p), 5'd0, 3'd0}, 12'h000, 0, value, status);
    if (status != 0 || value != 32'hABCD_1AB4)
      env.fail($sformatf("device 0 below port %0d: status %0d, ID %08x", p, status, value));
    for (int device = 1; device < 32; device += 9) begin
      config_access(0, 1, {port_bus(p), 5'(device), 3'd0}, 12'h000, 0, value, status);
      if (status != 3'b001)
        env.fail($sformatf(
                 "device %0d below port %0d completed with status %0d, expected UR by the device number rule",
                 device,
                 p,
                 status
                 ));
    end
    config_access(0, 1, {port_bus(p), 5'd0, 3'd5}, 12'h000, 0, value, status);
    if (status != 0)
      env.fail($sformatf(
               "function 5 of device 0 below port %0d completed with status %0d", p, status));

    begin_case($sformatf("port %0d: ARI Forwarding Enable lifts the device number rule", p));
    config_read(1, bridge_target(p), 12'h070, value);
    config_write(1, bridge_target(p), 12'h070, value | 32'h20);
    config_access(0, 1, {port_bus(p), 5'd3, 3'd1}, 12'h000, 0, value, status);
    if (status != 0)
      env.fail(
          $sformatf(
          "ARI function 25 below port %0d completed with status %0d, expected forwarding", p, status
          ));
    config_read(1, bridge_target(p), 12'h070, value);
    config_write(1, bridge_target(p), 12'h070, value & ~32'h20);

    // Type 1 to a bus below the secondary bus is forwarded unchanged; the endpoint rejects it
    config_access(0, 1, {8'(port_bus(p) + 1), 8'h00}, 12'h000, 0, value, status);
    if (status != 3'b001)
      env.fail($sformatf(
               "Type 1 below port %0d's secondary bus completed with status %0d, the endpoint answers UR",
               p,
               status
               ));
    config_access(0, 1, {8'hF0, 8'h00}, 12'h000, 0, value, status);
    if (status != 3'b001)
      env.fail($sformatf("Type 1 to a bus outside every range completed with status %0d", status));
    config_write(1, {port_bus(p), 8'h00}, 12'h010, 32'h1234_5678);
    config_read(1, {port_bus(p), 8'h00}, 12'h010, value);
    if (!config_nowait && value != 32'h1234_5678)
      env.fail($sformatf("endpoint below port %0d reads back %08x through Type 0", p, value));
  endtask


  // Read a 64-bit traffic counter, low word first
  task read_counter(int p, bit [11:0] offset, output longint value);
    bit [31:0] low, high;
    bit slave_error;
    apb.read(COUNT_BASE + 12'(128 * p) + offset, low, slave_error);
    if (slave_error) env.fail($sformatf("counter %03x of port %0d ends with PSLVERR", offset, p));
    apb.read(COUNT_BASE + 12'(128 * p) + offset + 12'd4, high, slave_error);
    value = {high, low};
  endtask

  task check_counter(int p, bit [11:0] offset, longint expected, string what);
    longint value;
    read_counter(p, offset, value);
    progress($sformatf("port %0d %s %0d, the model counts %0d", p, what, value, expected));
    if (value != expected)
      env.fail($sformatf("port %0d %s counter %0d, the model counts %0d", p, what, value, expected
               ));
  endtask

  // Send one memory TLP and count it, with the completion its read will get
  function void counted(int source, pza_tlp tlp);
    pza_route route = env.model.route(source, tlp);
    counters.count(env.model, source, tlp, route);
    if (route.outcome == OUT_PORT && !tlp.has_data()) begin
      bit [31:0] data[$];
      pza_tlp completion;
      for (int i = 0; i < int'(tlp.length); i++) data.push_back(0);
      completion = pza_tlp::completion(tlp, env.agents[route.egress].id, 3'b000,
                                       12'(4 * tlp.length), 7'(tlp.address), data);
      counters.count(env.model, route.egress, completion, env.model.route(route.egress, completion
                     ));
    end
  endfunction

  // Clear every counter, send known traffic, and compare the counters with the model
  task counter_phase();
    bit slave_error;
    bit [31:0] value;
    int last = env.model.num_active() - 1;
    env.drain(20000);
    begin_case("counters cleared, then known traffic on every port");
    for (int p = 0; p <= last; p++) begin
      for (int offset = 0; offset < 'h20; offset += 8)
      apb.write(COUNT_BASE + 12'(128 * p) + 12'(offset + 4 * (offset / 8 % 2)), 32'hFFFF_FFFF,
                slave_error);
      for (int k = 0; k < 15; k++)
      apb.write(COUNT_BASE + 12'(128 * p) + 12'h20 + 12'(4 * k), 32'h0, slave_error);
    end
    counters.clear();
    for (int p = 0; p <= last; p++) check_counter(p, 12'h00, 0, "TLP_IN after the clear");

    for (int p = 1; p <= last; p++)
      for (int i = 0; i < 10 + p; i++) begin
        counted(0, env.agents[0].write(port_memory_base(p) + 64'h0004_0000 + 64'(64 * i), 1 + i));
        if (i % 2 == 0)
          counted(0, env.agents[0].read(port_memory_base(p) + 64'h0004_0000 + 64'(64 * i), 16));
        if (i % 3 == 0) counted(p, env.agents[p].write(64'h1000_0000 + 64'(64 * i), 8));
      end
    counted(0, env.agents[0].read(64'h9000_0000, 1));
    env.drain(40000);

    for (int p = 0; p <= last; p++) begin
      check_counter(p, 12'h00, counters.tlp_in[p], "TLP_IN");
      check_counter(p, 12'h08, counters.tlp_out[p], "TLP_OUT");
      check_counter(p, 12'h10, counters.dw_in[p], "DW_IN");
      check_counter(p, 12'h18, counters.dw_out[p], "DW_OUT");
      for (int k = 0; k < 15; k++) begin
        apb.read(COUNT_BASE + 12'(128 * p) + 12'h20 + 12'(4 * k), value, slave_error);
        if (value != 32'(counters.errors[p][k]))
          env.fail($sformatf(
                   "port %0d ERROR[%0d] counter %0d, the model counts %0d",
                   p,
                   k,
                   value,
                   counters.errors[p][k]
                   ));
      end
    end
  endtask

  // Count only the good copies of cut-through writes that the root nullifies at their end
  task nullified_counter_phase();
    bit slave_error;
    int nullified_before = env.partners[1].nullified_received;
    begin_case("512-byte writes to port 1, every other one nullified at its end");
    for (int p = 0; p <= 1; p++) begin
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0850);
      env.agents[p].max_payload = 512;
    end
    env.drain(20000);

    // Clear the traffic counters of both ports
    for (int p = 0; p <= 1; p++)
      for (int offset = 0; offset < 'h20; offset += 8)
        apb.write(COUNT_BASE + 12'(128 * p) + 12'(offset), 32'hFFFF_FFFF, slave_error);
    counters.clear();

    // Send each write nullified, then again with a good end
    for (int i = 0; i < 8; i++) begin
      env.partners[0].nullify_next = 1;
      counted(0, env.agents[0].write(port_memory_base(1) + 64'h0008_0000 + 64'(512 * i), 128));
      while (env.partners[0].nullify_next != 0 || env.partners[0].tx_queue.size() != 0)
      env.wait_cycles(1);
    end
    env.drain(40000);
    progress(
        $sformatf(
        "port 1 received %0d nullified TLPs", env.partners[1].nullified_received - nullified_before
        ));
    if (env.partners[1].nullified_received == nullified_before)
      env.fail("no nullified write was cut through to port 1");

    for (int p = 0; p <= 1; p++) begin
      check_counter(p, 12'h00, counters.tlp_in[p], "TLP_IN");
      check_counter(p, 12'h08, counters.tlp_out[p], "TLP_OUT");
      check_counter(p, 12'h10, counters.dw_in[p], "DW_IN");
      check_counter(p, 12'h18, counters.dw_out[p], "DW_OUT");
    end
  endtask

  task run();
    bit up;
    int count;
    bit [31:0] value;

    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;

    begin_case("header reset values of every bridge against the cocotbext-pcie vectors");
    check_vectors(0);
    config_write(0, bridge_target(0), 12'h018, {
                 8'd0, 8'(port_bus(8) + 3), internal_bus, upstream_bus});
    for (int p = 1; p < 9; p++) if (env.model.active(p)) check_vectors(p);

    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    for (int p = 0; p < 9; p++) begin
      if (!env.model.active(p)) continue;
      begin_case($sformatf("bridge %0d: every register written with ones and zeros and read back", p
                 ));
      count = 0;
      for (int dw = 0; dw <= last_dw; dw++) begin
        if (dw >= 64 && dw < 'h100 / 4) continue;
        walk_register(p, dw);
        count++;
      end
      config_read(p != 0, bridge_target(p), 12'h120, value);
      check_read(p, 'h120 / 4, value, "past the last capability");
      config_read(p != 0, bridge_target(p), 12'hFFC, value);
      check_read(p, 'hFFC / 4, value, "at the end of the space");
      progress($sformatf("bridge %0d: %0d registers walked", p, count));
      env.drain(20000);
    end

    for (int p = 1; p < 9; p++) if (env.model.active(p)) conversion(p);
    env.drain(20000);

    begin_case("traffic after the walk, through the restored windows");
    for (int p = 1; p < 9; p++)
      if (env.model.active(p))
        for (int i = 0; i < 8; i++) begin
          void'(env.agents[0].write(port_memory_base(p) + 64'(64 * i), 16));
          void'(env.agents[0].read(port_memory_base(p) + 64'(64 * i), 16));
          void'(env.agents[p].write(64'h1000_0000 + 64'(64 * i), 16));
        end
    env.drain(40000);

    counter_phase();
    nullified_counter_phase();
  endtask
endclass
