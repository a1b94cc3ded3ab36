// INTC and INTD wires and INTx from the root

class tb_corner_intx extends pza_test_base;
  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_corner_intx", test_env, test_apb);
  endfunction

  // Upstream wire of a pin (0 is INTA) of downstream port p
  function int wire_of(int p, int pin);
    return (pin + p - 1) % 4;
  endfunction

  function void expect_wire(int wire_index, bit assert_wire);
    bit [7:0] code = 8'(assert_wire ? 8'h20 + wire_index : 8'h24 + wire_index);
    env.scoreboard.expect_switch_message(0, pza_tlp::message(
                                         3'b100, code, env.model.bridge_id(0), '{}));
  endfunction

  task intx(int p, int pin, bit assert_pin);
    bit [7:0] code = 8'(assert_pin ? 8'h20 + pin : 8'h24 + pin);
    env.partners[p].send(pza_tlp::message(3'b100, code, env.agents[p].id, '{}));
    env.wait_cycles(300);
  endtask

  // Drop and restore the link of port p
  task bounce(int p);
    env.hold_link_down[p] = 1;
    env.wait_cycles(500);
    env.hold_link_down[p] = 0;
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(p);
    env.drain(20000);
  endtask

  task run();
    bit up;
    int messages_before[3];

    set_partner_credits(4, 16, 2, 16);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("port 1 asserts and deasserts INTC, then INTD");
    for (int pin = 2; pin < 4; pin++) begin
      expect_wire(wire_of(1, pin), 1);
      intx(1, pin, 1);
      expect_wire(wire_of(1, pin), 0);
      intx(1, pin, 0);
    end
    env.drain(5000);

    begin_case("ports 1 and 2 share INTC and INTD; only changes of the OR are sent");
    expect_wire(wire_of(1, 2), 1);
    intx(1, 2, 1);
    intx(2, 1, 1);
    expect_wire(wire_of(1, 3), 1);
    intx(1, 3, 1);
    intx(2, 2, 1);
    env.drain(5000);

    begin_case("port 1 goes down: port 2 still holds INTC and INTD, so nothing is sent");
    bounce(1);

    begin_case("port 2 goes down: its clear marker deasserts INTC and INTD");
    expect_wire(wire_of(2, 1), 0);
    expect_wire(wire_of(2, 2), 0);
    bounce(2);

    begin_case("Assert_INTA and Deassert_INTA from the root are Malformed and dropped");
    for (int p = 0; p < 3; p++) messages_before[p] = env.agents[p].messages.size();
    for (int code = 8'h20; code < 8'h28; code += 4) begin
      pza_tlp   message = pza_tlp::message(3'b100, 8'(code), root_id, '{});
      pza_route route = env.model.route(0, message.copy());
      if (route.error_kind != ERROR_MALFORMED_TLP)
        env.fail($sformatf(
                 "the model routes %s from the root as '%s', not Malformed",
                 message.describe(),
                 route.reason
                 ));
      env.partners[0].send(message);
      env.wait_cycles(200);
    end
    env.drain(5000);
    for (int p = 0; p < 3; p++)
      if (env.agents[p].messages.size() != messages_before[p])
        env.fail($sformatf(
                 "port %0d received %0d messages after the root's INTx",
                 p,
                 env.agents[p].messages.size() - messages_before[p]
                 ));
  endtask
endclass
