// Ordering with relaxed ordering and ID-based ordering

class tb_ordering extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_ordering", test_env, test_apb);
  endfunction

  function bit [63:0] root_address(int i);
    return 64'h1000_0000 + 64'(64 * i);
  endfunction

  task run();
    bit up;
    pza_agent root = env.agents[0];
    pza_agent endpoint = env.agents[1];
    int writes_before;
    int passes_before;

    set_partner_credits(4, 16, 2, 16);
    set_ack_delay(0, 20);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress(
        "root holds posted credits; completions with and without RO and reads with and without IDO follow posted writes");
    env.partners[0].hold_release[0] = 1;
    writes_before = root.writes_received;
    passes_before = env.scoreboard.legal_passes;
    endpoint.hold_answers = 1;
    for (int i = 0; i < 20; i++)
      void'(root.read(port_memory_base(1) + 64'(256 * i), 16, i < 10 ? 3'b010 : 3'b000));
    env.wait_cycles(400);
    endpoint.function_number = 1;
    for (int i = 0; i < 30; i++) void'(endpoint.write(root_address(i), 16));
    env.wait_cycles(200);
    endpoint.function_number = 0;
    endpoint.release_answers();
    for (int i = 0; i < 20; i++)
      void'(endpoint.read(root_address(100 + i), 4, i < 10 ? 3'b100 : 3'b000));
    env.wait_cycles(3000);
    progress($sformatf(
             "%0d passing pairs while posted credits were held",
             env.scoreboard.legal_passes - passes_before
             ));
    report_passes();

    // The case needs writes still held at the switch while the completions and reads entered it
    if (root.writes_received - writes_before >= 30)
      env.fail("every posted write reached the root before its credits were released");
    if (endpoint.held_answers.size() != 0 || env.partners[1].tx_queue.size() != 0)
      env.fail("completions or reads of port 1 had not entered the switch while writes were held");
    if (env.scoreboard.legal_passes == passes_before)
      env.fail("no completion with RO and no read with IDO passed the held posted writes");
    env.partners[0].hold_release[0] = 0;
    env.drain(40000);

    progress("root holds non-posted credits; posted writes after reads must still arrive");
    env.partners[0].hold_release[1] = 1;
    writes_before = root.writes_received;
    for (int i = 0; i < 12; i++) void'(endpoint.read(root_address(200 + i), 4));
    env.wait_cycles(200);
    for (int i = 0; i < 20; i++) void'(endpoint.write(root_address(300 + i), 16));
    env.wait_cycles(3000);
    if (root.writes_received - writes_before != 20)
      env.fail(
          $sformatf(
          "%0d of 20 posted writes passed the blocked reads", root.writes_received - writes_before
          ));
    env.partners[0].hold_release[1] = 0;
    env.drain(40000);

    progress(
        "port 1 holds non-posted credits; posted writes from the root after reads must still arrive");
    env.partners[1].hold_release[1] = 1;
    writes_before = endpoint.writes_received;
    for (int i = 0; i < 12; i++) void'(root.read(port_memory_base(1) + 64'(64 * i), 4));
    env.wait_cycles(200);
    for (int i = 0; i < 20; i++)
      void'(root.write(port_memory_base(1) + 64'h1000 + 64'(64 * i), 16));
    env.wait_cycles(3000);
    if (endpoint.writes_received - writes_before != 20)
      env.fail($sformatf(
               "%0d of 20 posted writes passed the blocked reads",
               endpoint.writes_received - writes_before
               ));
    env.partners[1].hold_release[1] = 0;
    env.drain(40000);

    progress("mixed random traffic with RO and IDO under backpressure");
    passes_before = env.scoreboard.legal_passes;
    for (int i = 0; i < 400; i++) begin
      int source = $urandom_range(1);
      bit [2:0] attributes = 3'($urandom_range(7));
      bit [63:0] address = source == 0 ? port_memory_base(
          1
      ) + 64'(64 * ($urandom_range(
          4000
      ))) : root_address(
          400 + i
      );
      while (env.partners[source].tx_queue.size() > 8 || !env.agents[source].tags_free())
      env.wait_cycles(1);
      env.agents[source].function_number = 3'($urandom_range(1));
      if ($urandom_range(1))
        void'(env.agents[source].write(address, 1 + $urandom_range(15), attributes));
      else void'(env.agents[source].read(address, 1 + $urandom_range(15), attributes));
      if (i % 50 == 0) env.partners[$urandom_range(1)].hold_release[$urandom_range(2)] = 1;
      if (i % 50 == 25) for (int p = 0; p < 2; p++) env.partners[p].hold_release = '{0, 0, 0};
    end
    for (int p = 0; p < 2; p++) begin
      env.partners[p].hold_release  = '{0, 0, 0};
      env.agents[p].function_number = 0;
    end
    env.drain(60000);
    progress($sformatf(
             "%0d passing pairs in the random traffic", env.scoreboard.legal_passes - passes_before
             ));
    report_passes();
    if (env.scoreboard.legal_passes == passes_before)
      env.fail(
          "no TLP of the random traffic passed an earlier one, so the held credits blocked nothing");
  endtask

  function void report_passes();
    foreach (env.scoreboard.passes_by_rule[rule])
    progress($sformatf("%0d passes so far by the rule %s", env.scoreboard.passes_by_rule[rule], rule
             ));
  endfunction
endclass
