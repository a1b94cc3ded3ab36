// INTx virtual wires across the bridges

class tb_intx extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_intx", test_env, test_apb);
  endfunction

  // Wire of pin (0 is INTA) from downstream port p
  function int wire_of(int p, int pin);
    return (pin + p - 1) % 4;
  endfunction

  function void expect_wire(int wire_index, bit assert_wire);
    env.scoreboard.expect_switch_message(0, pza_tlp::message(
                                         3'b100,
                                         8'(assert_wire ? 8'h20 + wire_index : 8'h24 + wire_index),
                                         env.model.bridge_id(
                                             0
                                         ),
                                         '{}
                                         ));
  endfunction

  task intx(int p, int pin, bit assert_pin);
    env.partners[p].send(pza_tlp::message(
                         3'b100, 8'(assert_pin ? 8'h20 + pin : 8'h24 + pin), env.agents[p].id, '{}
                         ));
    env.wait_cycles(300);
  endtask

  task run();
    bit up;
    int other = env.model.num_active() > 5 ? 5 : -1;

    set_partner_credits(4, 16, 2, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress("Assert and Deassert from port 1, then from port 2 on the next wire");
    expect_wire(wire_of(1, 0), 1);
    intx(1, 0, 1);
    expect_wire(wire_of(1, 0), 0);
    intx(1, 0, 0);
    expect_wire(wire_of(2, 0), 1);
    intx(2, 0, 1);
    env.drain(5000);

    if (other > 0) begin
      progress(
          "ports 1 and 5 share a wire: only changes of the OR are sent, repeated to catch credit leaks");
      for (int i = 0; i < 60; i++) begin
        expect_wire(wire_of(1, 0), 1);
        intx(1, 0, 1);
        intx(other, 0, 1);
        intx(1, 0, 0);
        expect_wire(wire_of(1, 0), 0);
        intx(other, 0, 0);
      end
      for (int i = 0; i < 40; i++) void'(env.agents[1].write(64'h1000_0000 + 64'(64 * i), 16));
      env.drain(20000);
    end

    if (other > 0) begin
      progress(
          "ports 1 and 5 assert the shared wire and port 1 goes down: the wire stays asserted");
      expect_wire(wire_of(1, 0), 1);
      intx(1, 0, 1);
      intx(other, 0, 1);
      env.drain(5000);
      env.hold_link_down[1] = 1;
      env.wait_cycles(500);
      env.hold_link_down[1] = 0;
      env.wait_link_active(20000);
      env.wait_cycles(300);
      env.port_settled(1);
      env.drain(20000);
      progress("port 5 deasserts: now the OR falls and the wire is deasserted");
      expect_wire(wire_of(1, 0), 0);
      intx(other, 0, 0);
      env.drain(5000);
    end

    progress("port 2 goes down while its INTA is asserted: the switch deasserts the wire");
    expect_wire(wire_of(2, 0), 0);
    env.hold_link_down[2] = 1;
    env.wait_cycles(500);
    env.hold_link_down[2] = 0;
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(2);
    env.drain(20000);
  endtask
endclass
