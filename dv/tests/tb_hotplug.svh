// Hot-plug slot registers and sideband

class tb_hotplug extends pza_test_base;
  localparam bit [11:0] SLOT_CONTROL = 12'h060;  // Slot Control and Slot Status

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_hotplug", test_env, test_apb);
  endfunction

  task expect_slot_status(int p, bit [15:0] mask, bit [15:0] expected, string what);
    bit [31:0] value;
    config_read(1, bridge_target(p), SLOT_CONTROL, value);
    if ((value[31:16] & mask) != expected)
      env.fail($sformatf(
               "port %0d Slot Status %04x after %s, expected %04x under mask %04x",
               p,
               value[31:16],
               what,
               expected,
               mask
               ));
  endtask

  task run();
    bit up;
    int last = env.model.num_active() - 1;

    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("slot outputs after reset: power on, indicators off");
    for (int p = 1; p <= last; p++)
      if (env.hp_power_enable[p-1] !== 1'b1 || env.hp_attention_led[p-1] !== 2'd3 || env.hp_power_led[p-1] !== 2'd3)
        env.fail($sformatf(
                 "port %0d slot outputs power %0b attention %0d power led %0d after reset",
                 p,
                 env.hp_power_enable[p-1],
                 env.hp_attention_led[p-1],
                 env.hp_power_led[p-1]
                 ));

    for (int p = 1; p <= last; p++) begin
      begin_case(
          $sformatf(
          "port %0d: clear the events of link-up and presence, then press the attention button", p
          ));
      config_write(1, bridge_target(p), SLOT_CONTROL, 32'h010B_0000 | 32'h0000_03C0);
      expect_slot_status(p, 16'h010B, 16'h0000, "clearing");
      expect_slot_status(p, 16'h0040, 16'h0040, "presence");
      env.hp_attention_button[p-1] = 1;
      env.wait_cycles(20);
      env.hp_attention_button[p-1] = 0;
      env.wait_cycles(20);
      expect_slot_status(p, 16'h0001, 16'h0001, "an attention button press");
      env.hp_power_fault[p-1] = 1;
      env.wait_cycles(20);
      expect_slot_status(p, 16'h0002, 16'h0002, "a power fault");
      env.hp_power_fault[p-1] = 0;
      config_write(1, bridge_target(p), SLOT_CONTROL, 32'h0003_0000 | 32'h0000_03C0);
      expect_slot_status(p, 16'h0003, 16'h0000, "clearing the button and fault");

      begin_case($sformatf("port %0d: indicators and power controller follow Slot Control", p));
      config_write(1, bridge_target(p), SLOT_CONTROL, 32'h0000_0000 | (32'd1 << 6) | (32'd2 << 8));
      env.wait_cycles(10);
      if (env.hp_attention_led[p-1] !== 2'd1 || env.hp_power_led[p-1] !== 2'd2 || env.hp_power_enable[p-1] !== 1'b1)
        env.fail($sformatf(
                 "port %0d indicators %0d and %0d, power %0b, after Slot Control writes",
                 p,
                 env.hp_attention_led[p-1],
                 env.hp_power_led[p-1],
                 env.hp_power_enable[p-1]
                 ));
      config_write(1, bridge_target(p), SLOT_CONTROL, 32'h0000_03C0);
    end

    begin_case("presence of port 1 drops and returns");
    env.hp_presence[0] = 0;
    env.wait_cycles(20);
    expect_slot_status(1, 16'h0048, 16'h0008, "presence falling");
    env.hp_presence[0] = 1;
    env.wait_cycles(20);
    config_write(1, bridge_target(1), SLOT_CONTROL, 32'h0008_03C0);
    expect_slot_status(1, 16'h0048, 16'h0040, "presence back");
    env.drain(20000);
  endtask
endclass
