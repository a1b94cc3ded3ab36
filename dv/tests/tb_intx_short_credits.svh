// INTx clear markers against a root with few posted headers

class tb_intx_short_credits extends pza_test_base;
  localparam bit [11:0] LINK_CONTROL = 12'h058;
  localparam int DRAIN_LIMIT = 20000;
  localparam int SETTLE_LIMIT = 3000;
  int root_posted_headers = 2;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_intx_short_credits", test_env, test_apb);
    void'($value$plusargs("root_posted_headers=%d", root_posted_headers));
  endfunction

  function void device_intx(int p, int pin, bit level);
    bit [7:0] code = 8'(level ? 8'h20 + pin : 8'h24 + pin);
    env.partners[p].send(pza_tlp::message(3'b100, code, env.agents[p].id, '{}));
  endfunction

  function string message_name(bit [7:0] code);
    string name = "Assert";
    if (code[2]) name = "Deassert";
    return {name, "_", pza_intx_wires::wire_name(int'(code[1:0]))};
  endfunction

  // INTx messages the root received from the given index on, as names in arrival order
  function string root_messages(int from, output int count);
    string text = "";
    count = 0;
    for (int i = from; i < env.agents[0].messages.size(); i++) begin
      pza_tlp tlp = env.agents[0].messages[i];
      if (!pza_intx_wires::is_intx(tlp)) continue;
      if (count > 0) text = {text, " "};
      text = {text, message_name(tlp.msg_code)};
      count++;
    end
    return text;
  endfunction

  // Drain, then the root's wires must come to show the OR of every source
  task settle(string what);
    string text;
    int waited = 0;
    env.drain(DRAIN_LIMIT);
    while (env.model.intx.root_wires != env.model.intx.wires() && waited < SETTLE_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(300);
    text = env.model.intx.settle();
    if (text != "") env.fail($sformatf("%s: %s", what, text));
    else
      progress(
          $sformatf(
          "%s: root wires INTD to INTA %04b as the sources give", what, env.model.intx.root_wires));
  endtask

  // Set Link Disable of a bridge and wait for its link to drop
  task link_disable(int p);
    int waited = 0;
    config_write(1, bridge_target(p), LINK_CONTROL, 32'h0000_0010);
    while (env.partners[p].link_up && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[p].link_up) env.fail($sformatf("the link of port %0d stayed up", p));
    else progress($sformatf("port %0d link down %0d cycles after Link Disable", p, waited));
  endtask

  task link_enable(int p);
    config_write(1, bridge_target(p), LINK_CONTROL, 32'h0000_0000);
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(p);
  endtask

  task run();
    bit up;
    int from;
    int count;
    string seen;

    begin_case("bring-up and enumeration");
    if (env.model.num_active() < 9) begin
      env.fail("the test needs the x4 strap");
      return;
    end
    env.scoreboard.intx_checked = 1;
    set_partner_credits(8, 64, 8, 64);
    env.partners[0].adv_hdr  = '{root_posted_headers, 8, 0};
    env.partners[0].adv_data = '{32, 8, 0};
    progress($sformatf("root advertises %0d posted headers", root_posted_headers));
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(DRAIN_LIMIT);

    begin_case("port 1 asserts INTA, then bridge 1 disables its link");
    device_intx(1, 0, 1);
    settle("port 1 asserted");
    from = env.agents[0].messages.size();
    link_disable(1);
    env.wait_cycles(200);
    progress("port 2 asserts INTB, which is INTC upstream");
    device_intx(2, 1, 1);
    settle("port 1 down and port 2 asserted");
    seen = root_messages(from, count);
    if (seen != "Deassert_INTA Assert_INTC")
      env.fail($sformatf(
               "root saw %0d INTx messages (%s), expected Deassert_INTA Assert_INTC", count, seen));
    else progress($sformatf("root saw %s", seen));
    link_enable(1);

    begin_case("port 3 asserts every pin and goes down with the root's credits returned slowly");
    for (int pin = 0; pin < 4; pin++) device_intx(3, pin, 1);
    settle("port 3 asserted");
    env.partners[0].release_delay_min = 150;
    env.partners[0].release_delay_max = 400;
    for (int i = 0; i < 8; i++) void'(env.agents[4].write(64'h2000_0000 + 64'(64 * i), 16));
    from = env.agents[0].messages.size();
    link_disable(3);
    settle("port 3 down");
    seen = root_messages(from, count);
    if (count != 3)
      env.fail($sformatf("root saw %0d INTx messages (%s), expected 3 Deassert_INTx", count, seen));
    else progress($sformatf("root saw %s", seen));
    env.partners[0].release_delay_min = 4;
    env.partners[0].release_delay_max = 40;
    link_enable(3);
    device_intx(2, 1, 0);
    settle("port 2 deasserted");
  endtask
endclass
