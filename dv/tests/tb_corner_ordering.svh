// Completions without data past held posted writes

class tb_corner_ordering extends pza_test_base;
  localparam int WRITES = 24;
  localparam string RULE = "CPL without data past P";

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_corner_ordering", test_env, test_apb);
  endfunction

  function bit [63:0] root_address(int i);
    return 64'h1000_0000 + 64'(64 * i);
  endfunction

  function int passes();
    return env.scoreboard.passes_by_rule.exists(RULE) ? env.scoreboard.passes_by_rule[RULE] : 0;
  endfunction

  task run();
    bit up;
    pza_agent root = env.agents[0];
    pza_agent endpoint = env.agents[1];
    int writes_before;
    int passes_before;
    bit [31:0] ignored;
    bit [2:0] status;

    set_partner_credits(4, 16, 2, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("root holds posted credits while port 1 writes to it");
    env.partners[0].hold_release[FC_P] = 1;
    writes_before = root.writes_received;
    passes_before = passes();
    for (int i = 0; i < WRITES; i++) void'(endpoint.write(root_address(i), 16));
    env.wait_cycles(400);

    // Each endpoint answers a configuration write with a completion without data
    begin_case("configuration writes to endpoint 1 complete past the held writes");
    for (int i = 0; i < 3; i++) begin
      config_access(1, 1, {port_bus(1), 8'h00}, 12'(12'h010 + 4 * i), 32'h1000_0000 * i, ignored,
                    status);
      if (status != 0)
        env.fail($sformatf(
                 "configuration write %0d to endpoint 1 completed with status %0d", i, status));
    end
    progress($sformatf(
             "%0d of %0d writes at the root, %0d passes by the rule %s",
             root.writes_received - writes_before,
             WRITES,
             passes() - passes_before,
             RULE
             ));
    if (root.writes_received - writes_before >= WRITES)
      env.fail("every posted write reached the root before the completions, so nothing was held");
    if (passes() - passes_before < 3)
      env.fail($sformatf(
               "%0d of 3 completions without data passed the held posted writes",
               passes() - passes_before
               ));

    begin_case("root returns its posted credits");
    env.partners[0].hold_release[FC_P] = 0;
    env.drain(20000);
    if (root.writes_received - writes_before != WRITES)
      env.fail($sformatf(
               "%0d of %0d writes reached the root", root.writes_received - writes_before, WRITES));
  endtask
endclass
