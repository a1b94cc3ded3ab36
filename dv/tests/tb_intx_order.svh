// INTx wire order under short root credits

class tb_intx_order extends pza_test_base;
  localparam bit [11:0] SLOT_CONTROL = 12'h060;  // Slot Control and Slot Status
  localparam bit [31:0] SLOT_EVENTS_CLEAR = 32'h010B_0000;
  localparam bit [31:0] SLOT_INDICATORS_OFF = 32'h0000_03C0;
  localparam bit [31:0] BUTTON_INTERRUPT = 32'h0000_0021;  // Attention Button and Hot-Plug enables
  localparam int SETTLE_LIMIT = 5000;
  int root_posted_headers = 4;
  bit round_failed;
  bit stopped;
  int bridge_port = 3;
  int sharing_port = 7;
  int clearing_port = 1;
  int holding_port = 5;
  int background[$];
  bit background_on;
  int background_writes;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_intx_order", test_env, test_apb);
    void'($value$plusargs("root_posted_headers=%d", root_posted_headers));
  endfunction

  function int wire_of(int p, int pin);
    return pza_intx_wires::wire_of(p, pin);
  endfunction

  function void device_intx(int p, int pin, bit level);
    bit [7:0] code = 8'(level ? 8'h20 + pin : 8'h24 + pin);
    env.partners[p].send(pza_tlp::message(3'b100, code, env.agents[p].id, '{}));
  endfunction

  // Posted writes toward the root from other ports, so the root's posted credits stay short
  task background_load(int p);
    int i = 0;
    while (background_on) begin
      if (env.partners[p].tx_queue.size() < 2) begin
        void'(env.agents[p].write(
            64'h2000_0000 + 64'(p) * 64'h0010_0000 + 64'(64 * (i++ % 1024)), 16
        ));
        background_writes++;
      end
      env.wait_cycles(40 + $urandom_range(40));
    end
  endtask

  task start_background();
    background_on = 1;
    foreach (background[i]) begin
      automatic int port = background[i];
      fork
        background_load(port);
      join_none
    end
  endtask

  // Once the partners are idle the root's wires must come to show the OR of every source and stay
  // so; a failed settle marks the round
  task settle(string what);
    string text;
    int waited = 0;
    env.drain(40000);
    while (env.model.intx.root_wires != env.model.intx.wires() && waited < SETTLE_LIMIT) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(300);
    text = env.model.intx.settle();
    if (text != "") begin
      env.fail($sformatf("%s: %s", what, text));
      round_failed = 1;
    end else
      progress($sformatf(
               "%s: root wires INTD to INTA %04b as the sources give after %0d cycles",
               what,
               env.model.intx.root_wires,
               waited
               ));
  endtask

  // Every round starts from asserted wires; when even that fails nothing later can be judged
  task settle_start();
    settle("device asserted");
    if (round_failed) begin
      stopped = 1;
      progress("a plain Assert_INTx did not reach the root, test stops here");
    end
  endtask

  // Slow the root's credit returns, so INTx messages wait for posted headers at the upstream egress
  function void slow_root(bit slow);
    env.partners[0].release_delay_min = slow ? 150 : 4;
    env.partners[0].release_delay_max = slow ? 400 : 40;
  endfunction

  task bounce(int p);
    env.hold_link_down[p] = 1;
    env.wait_cycles(600);
    env.hold_link_down[p] = 0;
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(p);
  endtask

  // Port 3's Deassert_INTA crosses while bridge 3 raises its own INTA on the same wire
  task bridge_race(int offset);
    int wire_index = wire_of(bridge_port, 0);
    begin_case($sformatf(
               "device %0d deasserts INTA and bridge %0d asserts its own INTA %0d cycles later",
               bridge_port,
               bridge_port,
               offset
               ));
    device_intx(bridge_port, 0, 1);
    if (offset % 3 == 0) device_intx(sharing_port, 0, 1);
    settle_start();
    if (stopped) return;

    slow_root(1);
    start_background();
    env.wait_cycles(200);
    if (offset < 0) begin
      press_button(bridge_port);
      env.wait_cycles(-offset);
      device_intx(bridge_port, 0, 0);
    end else begin
      device_intx(bridge_port, 0, 0);
      env.wait_cycles(offset);
      press_button(bridge_port);
    end
    env.wait_cycles(300);
    background_on = 0;
    settle($sformatf("%s held by bridge %0d", pza_intx_wires::wire_name(wire_index), bridge_port));
    slow_root(0);

    progress($sformatf("bridge %0d clears Attention Button Pressed", bridge_port));
    env.model.intx.bridge_level(bridge_port, 0);
    config_write(1, bridge_target(bridge_port), SLOT_CONTROL,
                 SLOT_EVENTS_CLEAR | SLOT_INDICATORS_OFF | BUTTON_INTERRUPT);
    if (offset % 3 == 0) device_intx(sharing_port, 0, 0);
    settle("bridge released");
  endtask

  task press_button(int p);
    env.model.intx.bridge_level(p, 1);
    env.hp_attention_button[p-1] = 1;
    env.wait_cycles(6);
    env.hp_attention_button[p-1] = 0;
  endtask

  // Port 1's device holds all four pins, then the port goes down under short root credits
  task clear_marker(int round, bit shared);
    int held_pin = round % 4;
    int falling = 4;
    begin_case($sformatf(
               "round %0d: port %0d goes down holding INTA to INTD%s",
               round,
               clearing_port,
               shared ? $sformatf(
                   ", port %0d holds %s",
                   holding_port,
                   pza_intx_wires::wire_name(
                       wire_of(holding_port, held_pin)
                   )
               ) : ""
               ));
    if (shared) begin
      device_intx(holding_port, held_pin, 1);
      falling = 3;
    end
    for (int pin = 0; pin < 4; pin++) device_intx(clearing_port, pin, 1);
    settle_start();
    if (stopped) return;

    slow_root(1);
    start_background();
    env.wait_cycles(100 + 37 * round);
    progress($sformatf("port %0d link lost; %0d wires must fall", clearing_port, falling));
    bounce(clearing_port);
    background_on = 0;
    settle($sformatf("port %0d cleared", clearing_port));
    slow_root(0);
    if (shared) begin
      device_intx(holding_port, held_pin, 0);
      settle($sformatf("port %0d released", holding_port));
    end
  endtask

  task run();
    bit up;
    int races = 0;
    int clears = 0;
    begin_case("bring-up and enumeration");
    if (env.model.num_active() < 9) begin
      env.fail("the test needs the x4 strap, where ports share wires");
      return;
    end
    env.scoreboard.intx_checked = 1;
    set_partner_credits(8, 64, 8, 64);
    env.partners[0].adv_hdr  = '{root_posted_headers, 8, 0};
    env.partners[0].adv_data = '{32, 8, 0};
    progress(
        $sformatf(
        "root advertises %0d posted headers and %0d posted data credits", root_posted_headers, 32));
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case($sformatf("bridge %0d raises INTA on Attention Button Pressed", bridge_port));
    config_write(1, bridge_target(bridge_port), SLOT_CONTROL,
                 SLOT_EVENTS_CLEAR | SLOT_INDICATORS_OFF | BUTTON_INTERRUPT);
    env.drain(5000);

    background = '{1, 6};
    // Stop the races at the first that fails, because the switch may then hold a wrong wire
    for (int offset = -16; offset <= 64 && !round_failed; offset += 8) begin
      bridge_race(offset);
      races++;
    end
    if (stopped) return;

    round_failed = 0;
    background   = '{2, 6};
    for (int round = 0; round < 8 && !round_failed && !stopped; round++) begin
      clear_marker(round, round >= 4);
      clears++;
    end
    progress($sformatf(
             "%0d races and %0d clear markers, %0d background writes to the root",
             races,
             clears,
             background_writes
             ));
  endtask
endclass
