// Main path test of every strap

class tb_main_x16 extends pza_test_base;
  int writes_per_phase = 200;
  int random_requests  = 600;

  function new(pza_env test_env, pza_apb test_apb, string test_name = "tb_main_x16");
    super.new(test_name, test_env, test_apb);
    void'($value$plusargs("requests=%d", random_requests));
  endfunction

  function int random_downstream(int except);
    int port;
    do port = 1 + $urandom_range(env.model.num_active() - 2); while (port == except);
    return port;
  endfunction

  function bit [63:0] random_address(int p, int bytes);
    bit [63:0] base = $urandom_range(1) ? port_prefetch_base(p) : port_memory_base(p);
    bit [63:0] offset = 64'($urandom_range(32'h000F_FFFF)) & ~64'h3;
    // Keep the request inside one 4 KiB page
    if ((offset & 64'hFFF) + 64'(bytes) > 64'h1000) offset = offset & ~64'hFFF;
    return base + offset;
  endfunction

  // Root memory lies below every switch window
  function bit [63:0] root_address(int bytes);
    bit [63:0] offset = 64'($urandom_range(32'h0FFF_FFFF)) & ~64'h3;
    if ((offset & 64'hFFF) + 64'(bytes) > 64'h1000) offset = offset & ~64'hFFF;
    return 64'h1000_0000 + offset;
  endfunction

  task wait_for_credit_room(int p);
    while (env.partners[p].tx_queue.size() > 8 || !env.agents[p].tags_free()) env.wait_cycles(1);
  endtask

  task run();
    bit up;
    pza_agent root = env.agents[0];
    pza_agent endpoint = env.agents[1];

    progress("partner credits small, Ack delays random");
    set_partner_credits(4, 16, 2, 16);
    set_ack_delay(0, 48);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress($sformatf(
             "%0d 64-byte writes from the upstream port to port 1 and port 2", writes_per_phase));
    for (int i = 0; i < writes_per_phase; i++) begin
      wait_for_credit_room(0);
      void'(root.write(random_address(1 + i % 2, 64), 16));
    end
    env.drain(40000);

    progress($sformatf(
             "%0d 64-byte reads from the upstream port with their completions", writes_per_phase));
    for (int i = 0; i < writes_per_phase; i++) begin
      wait_for_credit_room(0);
      void'(root.read(random_address(1 + i % 2, 64), 16));
    end
    env.drain(40000);

    progress("64-byte writes and reads from port 1 to the upstream port");
    for (int i = 0; i < writes_per_phase; i++) begin
      wait_for_credit_room(1);
      if (i % 2 == 0) void'(endpoint.write(root_address(64), 16));
      else void'(endpoint.read(root_address(64), 16));
    end
    env.drain(40000);

    progress(
        "unsupported requests: reads outside every window and into the requester's own window");
    for (int i = 0; i < 16; i++) begin
      void'(root.read(64'h9000_0000 + 64'(64 * i), 16));
      void'(root.write(64'h9100_0000 + 64'(64 * i), 4));
      void'(endpoint.read(port_memory_base(1) + 64'(64 * i), 4));
    end
    env.drain(20000);

    progress("poisoned writes are forwarded with EP; Malformed TLPs are dropped without an answer");
    for (int i = 0; i < 8; i++) begin
      pza_tlp poisoned = pza_tlp::mem_write(
          random_address(1 + i % 2, 64), '{32'h0BAD_0000 + i, 32'h1, 32'h2, 32'h3}, root_id
      );
      bit [31:0] long_payload[$];
      pza_tlp too_long, crossing;
      poisoned.ep = 1;
      env.partners[0].send(poisoned);
      for (int d = 0; d < 64; d++) long_payload.push_back($urandom());
      too_long = pza_tlp::mem_write(random_address(1, 256) & ~64'hFFF, long_payload, root_id);
      env.partners[0].send(too_long);
      crossing = pza_tlp::mem_read(port_memory_base(2) + 64'hFF0, 16, root_id, 10'h3F0 + 10'(i));
      env.partners[0].send(crossing);
    end
    env.drain(20000);

    progress($sformatf(
             "random writes and reads both ways and peer-to-peer, %0d requests", random_requests));
    for (int i = 0; i < random_requests; i++) begin
      int source = $urandom_range(2) == 0 ? 0 : random_downstream(0);
      int target;
      int bytes = 4 * (1 + $urandom_range(31));
      bit [63:0] address;
      if (source == 0) target = random_downstream(0);
      else target = $urandom_range(1) ? 0 : random_downstream(source);
      address = target == 0 ? root_address(bytes) : random_address(target, bytes);
      wait_for_credit_room(source);
      if ($urandom_range(99) < 55) void'(env.agents[source].write(address, bytes / 4));
      else void'(env.agents[source].read(address, bytes / 4));
      if ($urandom_range(9) == 0) env.wait_cycles($urandom_range(20));
    end
    env.drain(100000);
    progress("main path done");
  endtask
endclass
