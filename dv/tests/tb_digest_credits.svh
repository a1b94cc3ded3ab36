// Partner credits of TLPs with a digest

class tb_digest_credits extends pza_test_base;
  localparam int DRAIN_LIMIT = 20000;
  localparam bit [11:0] DEVICE_CONTROL = 12'h050;
  localparam bit [63:0] ROOT_MEMORY = 64'h2000_0000;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_digest_credits", test_env, test_apb);
  endfunction

  // Set TD with a digest the switch must forward unchanged
  function pza_tlp with_digest(pza_tlp tlp);
    tlp.td = 1;
    tlp.digest = $urandom();
    return tlp;
  endfunction

  function void write_from(int p, bit [63:0] address, int dws, bit digest = 1);
    bit [31:0] data[$];
    pza_tlp tlp;
    for (int i = 0; i < dws; i++) data.push_back($urandom());
    tlp = pza_tlp::mem_write(address, data, env.agents[p].requester());
    tlp.tag = 10'($urandom());
    env.agents[p].request(digest ? with_digest(tlp) : tlp);
  endfunction

  function void read_from(int p, bit [63:0] address, int dws);
    env.agents[p].request(
        with_digest(
        pza_tlp::mem_read(address, dws, env.agents[p].requester(), env.agents[p].allocate_tag())));
  endfunction

  // Drain and check that the port got every write of the case
  task expect_writes(int p, int start_count, int count);
    env.drain(DRAIN_LIMIT);
    if (env.agents[p].writes_received - start_count != count)
      env.fail($sformatf(
               "port %0d received %0d of %0d writes",
               p,
               env.agents[p].writes_received - start_count,
               count
               ));
    else progress($sformatf("port %0d received all %0d writes", p, count));
  endtask

  task run();
    bit up;
    int start_count;

    begin_case("bring-up with small partner data credits");
    if (env.model.num_active() != 5) begin
      env.fail("the test needs the x8 strap");
      return;
    end
    set_partner_credits(32, 256, 64, 256);
    env.partners[1].adv_data[FC_P]  = 32;
    env.partners[2].adv_data[FC_NP] = 32;
    env.partners[3].adv_data[FC_P]  = 64;
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    progress("Max_Payload_Size 512 bytes on every bridge");
    for (int p = 0; p < 5; p++)
      config_write(p != 0, bridge_target(p), DEVICE_CONTROL, 32'h0000_0850);
    env.drain(DRAIN_LIMIT);

    begin_case("512-byte write with a digest to port 1, which advertises 32 posted data credits");
    start_count = env.agents[1].writes_received;
    write_from(0, port_memory_base(1), 128);
    write_from(0, port_memory_base(1) + 64'h1000, 16, 0);
    expect_writes(1, start_count, 2);

    begin_case("40 reads with a digest to port 2, which advertises 32 non-posted data credits");
    start_count = env.agents[0].reads_done;
    for (int i = 0; i < 40; i++) read_from(0, port_memory_base(2) + 64'(64 * i), 16);
    env.drain(DRAIN_LIMIT);
    if (env.agents[0].reads_done - start_count != 40)
      env.fail($sformatf(
               "%0d of 40 reads to port 2 completed", env.agents[0].reads_done - start_count));
    else progress("all 40 reads to port 2 completed");

    begin_case(
        "100 writes of 64 bytes with a digest to port 3, which advertises 64 posted data credits");
    start_count = env.agents[3].writes_received;
    for (int i = 0; i < 100; i++) write_from(0, port_memory_base(3) + 64'(64 * i), 16);
    expect_writes(3, start_count, 100);

    begin_case("writes and reads with a digest from ports 1 to 3 to the root");
    start_count = env.agents[0].writes_received;
    for (int p = 1; p <= 3; p++) begin
      for (int i = 0; i < 40; i++)
      write_from(p, ROOT_MEMORY + 64'(p) * 64'h0010_0000 + 64'(64 * i), 16);
      for (int i = 0; i < 10; i++)
      read_from(p, ROOT_MEMORY + 64'(p) * 64'h0010_0000 + 64'(64 * i), 16);
    end
    expect_writes(0, start_count, 120);
  endtask
endclass
