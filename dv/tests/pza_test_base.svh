// Common test steps

class pza_test_base;
  string name;
  pza_env env;
  pza_apb apb;
  bit [15:0] root_id = 16'h0000;
  bit [7:0] upstream_bus = 8'd1;
  bit [7:0] internal_bus = 8'd2;
  bit enumerated;
  bit config_nowait = $test$plusargs("config_nowait");

  function new(string test_name, pza_env test_env, pza_apb test_apb);
    name = test_name;
    env  = test_env;
    apb  = test_apb;
  endfunction

  virtual task run();
  endtask

  function void progress(string text);
    $display("[%0d] %s: %s", env.cycle, name, text);
  endfunction

  // Start a case; errors from here on name it
  function void begin_case(string text);
    env.phase = text;
    progress(text);
  endfunction

  // Report the latency split of the measured TLPs; a split that was not seen fails
  function void report_latency_split();
    env.latency_split.collect();
    env.latency_split.report($sformatf("[%0d] %s:", env.cycle, name));
    if (env.latency_split.records == 0) env.fail("the latency monitor measured no switched TLP");
    if (env.latency_split.unmatched > 0)
      env.fail($sformatf("%0d bookings match no TLP sent by a partner", env.latency_split.unmatched
               ));
    if (latency_unmatched_bookings > 0)
      env.fail($sformatf("%0d bookings name no requester", latency_unmatched_bookings));
    if (latency_unmatched_starts > 0)
      env.fail($sformatf("%0d transmitted TLP starts match no booking", latency_unmatched_starts));
  endfunction

  // Link partner settings shared by the tests
  function void set_partner_credits(int hdr, int posted_data, int np_data, int cpl_data);
    for (int p = 0; p < 9; p++) begin
      env.partners[p].adv_hdr  = '{hdr, hdr, hdr};
      env.partners[p].adv_data = '{posted_data, np_data, cpl_data};
    end
  endfunction

  function void set_ack_delay(int low, int high);
    for (int p = 0; p < 9; p++) begin
      env.partners[p].ack_delay_min = low;
      env.partners[p].ack_delay_max = high;
    end
  endfunction

  // Bus number of the secondary side of downstream port p
  function bit [7:0] port_bus(int p);
    return 8'(internal_bus + 1 + 4 * (p - 1));
  endfunction

  function bit [63:0] port_memory_base(int p);
    return 64'h8000_0000 + 64'(p - 1) * 64'h0100_0000;
  endfunction

  function bit [63:0] port_prefetch_base(int p);
    return 64'h0000_0040_0000_0000 + 64'(p - 1) * 64'h0000_0000_1000_0000;
  endfunction

  // Issue one configuration request from the root and wait for its answer
  task config_access(bit write, bit type1, bit [15:0] target, bit [11:0] offset, bit [31:0] value,
                     output bit [31:0] read_value, output bit [2:0] status,
                     input bit [3:0] byte_enable = 4'hF);
    pza_tlp request, completion;
    request = pza_tlp::cfg_request(
        write,
        type1,
        target,
        offset,
        pza_ref_model::byte_swap(
            value
        ),
        byte_enable,
        root_id,
        env.agents[0].allocate_tag()
    );
    env.agents[0].request(request);
    read_value = 0;
    // Without waiting, later steps go on even when completions do not come back; the scoreboard still checks them
    if (config_nowait) begin
      env.wait_cycles(200);
      status = 3'b000;
      return;
    end
    env.wait_completion(env.agents[0], request, 5000, completion);
    status = 3'b111;
    if (completion == null) return;
    status = completion.status;
    if (completion.has_data()) read_value = pza_ref_model::byte_swap(completion.payload[0]);
  endtask

  task config_write(bit type1, bit [15:0] target, bit [11:0] offset, bit [31:0] value);
    bit [31:0] ignored;
    bit [ 2:0] status;
    config_access(1, type1, target, offset, value, ignored, status);
  endtask

  task config_read(bit type1, bit [15:0] target, bit [11:0] offset, output bit [31:0] value);
    bit [2:0] status;
    config_access(0, type1, target, offset, 0, value, status);
  endtask

  function bit [15:0] bridge_target(int p);
    return p == 0 ? {upstream_bus, 8'h00} : {internal_bus, 5'(p - 1), 3'd0};
  endfunction

  // Bring up the links and wait for DL_Active; a link that stays down ends the test
  task bring_up(output bit up);
    progress("waiting for DL_Active on every active port");
    for (int p = 0; p < 9; p++) if (env.model.active(p)) env.partners[p].set_link(1);
    env.wait_link_active(20000);
    up = 1;
    for (int p = 0; p < 9; p++) if (env.model.active(p) && !env.partners[p].active()) up = 0;
    if (up) env.check_initfc();
    if (!up) progress("links are not up, test stops here");
  endtask

  // Read the Type 1 header and the capabilities of one bridge; the scoreboard compares with the model
  task check_header(int p);
    bit [31:0] value;
    for (int r = 0; r < 16; r++) config_read(p != 0, bridge_target(p), 12'(4 * r), value);
    for (int r = 16; r < 37; r++) config_read(p != 0, bridge_target(p), 12'(4 * r), value);
    for (int r = 64; r < 75; r++) config_read(p != 0, bridge_target(p), 12'(4 * r), value);
  endtask

  // Enumerate the switch from the root
  task enumerate();
    bit [31:0] value;
    bit [2:0] status;
    int last_bus;

    enumerated = 0;
    progress("enumerating: upstream bridge through Type 0");
    config_access(0, 0, bridge_target(0), 12'h000, 0, value, status);
    if (status != 0) begin
      env.fail("the first configuration read got no successful completion, test stops here");
      return;
    end
    progress($sformatf("upstream bridge ID register %08x", value));
    check_header(0);
    last_bus = port_bus(8) + 3;
    config_write(0, bridge_target(0), 12'h018, {8'd0, 8'(last_bus), internal_bus, upstream_bus});
    config_read(0, bridge_target(0), 12'h018, value);

    progress("enumerating: downstream bridges through Type 1");
    for (int p = 1; p < 9; p++) begin
      if (!env.model.active(p)) continue;
      check_header(p);
      config_write(1, bridge_target(p), 12'h018, {
                   8'd0, 8'(port_bus(p) + 3), port_bus(p), internal_bus});
      config_read(1, bridge_target(p), 12'h018, value);
    end

    progress("enumerating: endpoints through Type 1 converted to Type 0");
    for (int p = 1; p < 9; p++) begin
      if (!env.model.active(p)) continue;
      config_write(1, {port_bus(p), 8'h00}, 12'h004, 32'h0000_0006);
      config_read(1, {port_bus(p), 8'h00}, 12'h000, value);
      if (!config_nowait && value != 32'hABCD_1AB4)
        env.fail($sformatf("endpoint %0d ID read %08x through Type 0 conversion", p, value));
      env.agents[p].id = {port_bus(p), 8'h00};
    end

    progress("enumerating: memory windows and Command enables");
    for (int p = 0; p < 9; p++) begin
      bit [63:0] memory_base, memory_limit, prefetch_base, prefetch_limit;
      if (!env.model.active(p)) continue;
      if (p == 0) begin
        memory_base = port_memory_base(1);
        memory_limit = port_memory_base(8) + 64'h00FF_FFFF;
        prefetch_base = port_prefetch_base(1);
        prefetch_limit = port_prefetch_base(8) + 64'h0FFF_FFFF;
      end else begin
        memory_base = port_memory_base(p);
        memory_limit = port_memory_base(p) + 64'h00FF_FFFF;
        prefetch_base = port_prefetch_base(p);
        prefetch_limit = port_prefetch_base(p) + 64'h0FFF_FFFF;
      end
      config_write(p != 0, bridge_target(p), 12'h020, {
                   memory_limit[31:20], 4'h0, memory_base[31:20], 4'h0});
      config_write(p != 0, bridge_target(p), 12'h024, {
                   prefetch_limit[31:20], 4'h0, prefetch_base[31:20], 4'h0});
      config_write(p != 0, bridge_target(p), 12'h028, prefetch_base[63:32]);
      config_write(p != 0, bridge_target(p), 12'h02C, prefetch_limit[63:32]);
      config_write(p != 0, bridge_target(p), 12'h004, 32'h0000_0007);
      for (int r = 1; r < 12; r++) config_read(p != 0, bridge_target(p), 12'(4 * r), value);
    end
    progress("enumeration done");
    enumerated = 1;
  endtask
endclass
