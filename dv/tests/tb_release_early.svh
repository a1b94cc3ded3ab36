// Port released before its PHY drops the link

class tb_release_early extends pza_test_base;
  localparam bit [11:0] CONTAIN_TRIGGER = 12'h008;
  localparam bit [11:0] CONTAIN_RELEASE = 12'h00C;
  localparam bit [11:0] CONTAIN_STATUS = 12'h080;
  localparam bit [11:0] BRIDGE_CONTROL = 12'h03C;
  localparam bit [11:0] LINK_CONTROL = 12'h058;
  localparam int VICTIM = 1;
  localparam int PHY_DELAY = 3000;
  localparam int QUIET_WAIT = 2500;
  localparam int RETURN_LIMIT = 20000;

  typedef enum int {
    CAUSE_CONTAINMENT,
    CAUSE_LINK_DISABLE,
    CAUSE_BUS_RESET
  } cause_e;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_release_early", test_env, test_apb);
  endfunction

  function string cause_name(cause_e cause);
    case (cause)
      CAUSE_CONTAINMENT: return "containment";
      CAUSE_LINK_DISABLE: return "Link Disable";
      default: return "Secondary Bus Reset";
    endcase
  endfunction

  // Read the request to the PHY that the cause raises
  function bit requested(cause_e cause);
    return cause == CAUSE_BUS_RESET ? env.hot_reset_requested[VICTIM] :
        env.link_disable_requested[VICTIM];
  endfunction

  task config_set(bit [11:0] offset, bit [31:0] value, bit [3:0] byte_enable, string what);
    bit [31:0] ignored;
    bit [ 2:0] status;
    config_access(1, 1, bridge_target(VICTIM), offset, value, ignored, status, byte_enable);
    if (status != 0) env.fail($sformatf("%s completed with status %0d", what, status));
  endtask

  task apply_cause(cause_e cause, bit set);
    bit slave_error;
    case (cause)
      CAUSE_CONTAINMENT: begin
        apb.write(set ? CONTAIN_TRIGGER : CONTAIN_RELEASE, 32'(1) << VICTIM, slave_error);
        if (slave_error) env.fail("containment control write ended with PSLVERR");
      end
      CAUSE_LINK_DISABLE:
      config_set(LINK_CONTROL, set ? 32'h0000_0010 : 32'h0, 4'b0011,
                 set ? "setting Link Disable" : "clearing Link Disable");
      default:
      config_set(BRIDGE_CONTROL, set ? 32'h0040_0000 : 32'h0, 4'b1100,
                 set ? "setting Secondary Bus Reset" : "clearing Secondary Bus Reset");
    endcase
  endtask

  // Send traffic both ways through the victim
  task exchange(int round, string when);
    pza_tlp read, write, completion;
    bit [63:0] root_address = 64'h1000_0000 + 64'(VICTIM) * 64'h0100_0000 + 64'(256 * round);
    read  = env.agents[0].read(port_memory_base(VICTIM) + 64'h0040_0000 + 64'(64 * round), 16);
    write = env.agents[VICTIM].write(root_address, 16);
    env.wait_completion(env.agents[0], read, 5000, completion);
    if (completion != null && completion.status != 0)
      env.fail($sformatf(
               "%s: root read to port %0d completed with status %0d from %04x",
               when,
               VICTIM,
               completion.status,
               completion.completer_id
               ));
    env.drain(20000);
    if (!env.agents[0].memory.exists(
            root_address
        ) || env.agents[0].memory[root_address] != write.payload[0])
      env.fail($sformatf("%s: write from port %0d never reached the root", when, VICTIM));
    else
      progress($sformatf(
               "%s: read to port %0d completed, write from port %0d reached the root",
               when,
               VICTIM,
               VICTIM
               ));
  endtask

  task release_case(cause_e cause, int round);
    bit [31:0] value;
    bit slave_error;
    longint start;
    longint release_cycle;
    longint fall_cycle = -1;
    longint drop_cycle = -1;
    int drops_before = env.link_drops[VICTIM];

    begin_case($sformatf("%s of port %0d, released before its PHY acts", cause_name(cause), VICTIM
               ));
    start = env.cycle;
    env.scoreboard.port_down(VICTIM, '{});
    apply_cause(cause, 1);

    // Wait for QUIET with the link still up
    do
      apb.read(CONTAIN_STATUS + 12'(4 * VICTIM), value, slave_error);
    while (!value[3] && env.cycle - start < QUIET_WAIT);
    progress($sformatf("CONTAIN_STATUS %08x %0d cycles after the cause", value, env.cycle - start));
    if (!value[3]) env.fail($sformatf("QUIET not set within %0d cycles", QUIET_WAIT));
    if (!requested(cause)) env.fail("no request to the PHY while the cause is set");
    if (env.link_drops[VICTIM] != drops_before || !env.partners[VICTIM].link_up) begin
      env.fail("the link dropped before the release, so the case was not reached");
      return;
    end

    // Release, then follow the request until the link drops
    apply_cause(cause, 0);
    release_cycle = env.cycle;
    progress($sformatf("released %0d cycles after the cause", release_cycle - start));
    while (env.cycle - release_cycle < 2 * PHY_DELAY) begin
      if (env.link_drops[VICTIM] != drops_before) begin
        drop_cycle = env.cycle;
        break;
      end
      if (!requested(cause) && fall_cycle < 0) fall_cycle = env.cycle;
      env.wait_cycles(1);
    end
    if (fall_cycle >= 0)
      env.fail($sformatf(
               "the request to the PHY fell %0d cycles after the release with the link still up",
               fall_cycle - release_cycle
               ));
    if (drop_cycle < 0) begin
      env.fail(
          $sformatf(
          "the link of port %0d is still up %0d cycles after the release", VICTIM, 2 * PHY_DELAY));
      apb.read(CONTAIN_STATUS + 12'(4 * VICTIM), value, slave_error);
      progress($sformatf("CONTAIN_STATUS %08x with the port closed", value));
      exchange(round, "with the link never dropped");
      return;
    end
    progress($sformatf("link dropped %0d cycles after the release", drop_cycle - release_cycle));

    // Wait for the port to return to service
    env.wait_cycles(300);
    env.wait_link_active(RETURN_LIMIT);
    env.wait_cycles(200);
    if (requested(cause)) env.fail("the request to the PHY is still up after the link returned");
    apb.read(CONTAIN_STATUS + 12'(4 * VICTIM), value, slave_error);
    progress($sformatf("CONTAIN_STATUS %08x after the link returned", value));
    if (slave_error || value[3:0] != 4'h0)
      env.fail($sformatf("CONTAIN_STATUS %08x after the link returned, expected 0", value));
    env.port_settled(VICTIM);
    exchange(round, "after the link returned");
  endtask

  task run();
    bit up;
    begin_case("bring-up and enumeration");
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);
    exchange(0, "before the first case");

    env.phy_down_delay[VICTIM] = PHY_DELAY;
    release_case(CAUSE_CONTAINMENT, 1);
    release_case(CAUSE_LINK_DISABLE, 2);
    release_case(CAUSE_BUS_RESET, 3);
  endtask
endclass
