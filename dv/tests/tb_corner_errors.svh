// ERR messages from downstream ports

class tb_corner_errors extends pza_test_base;
  localparam bit [11:0] SECONDARY_STATUS = 12'h01C;
  localparam bit [11:0] BRIDGE_CONTROL = 12'h03C;
  localparam bit [7:0] ERR_CODES[3] = '{8'h30, 8'h31, 8'h33};
  localparam bit [11:0] COUNT_BASE = 12'h400;

  pza_counter_model counters = new();

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_corner_errors", test_env, test_apb);
  endfunction

  // Clear the error counters of the active ports and the model's counts
  task clear_error_counters();
    bit slave_error;
    for (int p = 0; p < env.model.num_active(); p++)
      for (int k = 0; k < 15; k++)
        apb.write(COUNT_BASE + 12'(128 * p) + 12'h20 + 12'(4 * k), 32'h0, slave_error);
    counters.clear();
  endtask

  // Compare every error counter of the active ports with the model
  task check_error_counters();
    bit slave_error;
    bit [31:0] value;
    for (int p = 0; p < env.model.num_active(); p++)
      for (int k = 0; k < 15; k++) begin
        apb.read(COUNT_BASE + 12'(128 * p) + 12'h20 + 12'(4 * k), value, slave_error);
        if (slave_error || value != 32'(counters.errors[p][k]))
          env.fail($sformatf(
                   "port %0d ERROR[%0d] counter %0d, the model counts %0d",
                   p,
                   k,
                   value,
                   counters.errors[p][k]
                   ));
      end
    progress("error counters checked against the model");
  endtask

  // Set or clear Bridge Control SERR# Enable, leaving Secondary Bus Reset clear
  task serr_enable(int p, bit enable);
    bit [31:0] ignored;
    bit [ 2:0] status;
    config_access(1, p != 0, bridge_target(p), BRIDGE_CONTROL, {14'd0, enable, 17'd0}, ignored,
                  status, 4'b1100);
    if (status != 0)
      env.fail($sformatf("Bridge Control write of bridge %0d completed with status %0d", p, status
               ));
  endtask

  // Send ERR_COR, ERR_NONFATAL and ERR_FATAL from port p; the model decides where they go
  task send_errors(int p, bit expect_forwarded);
    foreach (ERR_CODES[i]) begin
      pza_tlp   message = pza_tlp::message(3'b000, ERR_CODES[i], env.agents[p].requester(), '{});
      pza_route route = env.model.route(p, message.copy());
      if ((route.outcome == OUT_PORT) != expect_forwarded)
        env.fail($sformatf(
                 "the model routes %s from port %0d as '%s', the case needs it %s",
                 message.describe(),
                 p,
                 route.reason,
                 expect_forwarded ? "forwarded" : "dropped"
                 ));
      counters.count(env.model, p, message, route);
      env.partners[p].send(message);
      env.wait_cycles(20);
    end
    env.drain(5000);
  endtask

  // Compare and clear Received System Error of bridge p
  task check_received_error(int p);
    bit [31:0] value;
    bit [2:0] status;
    bit expected = env.model.bridge[p].received_system_error();
    config_read(1, bridge_target(p), SECONDARY_STATUS, value);
    progress($sformatf("bridge %0d Received System Error %0b, model %0b", p, value[30], expected));
    if (value[30] != expected)
      env.fail($sformatf(
               "bridge %0d Received System Error reads %0b, expected %0b", p, value[30], expected));
    config_access(1, 1, bridge_target(p), SECONDARY_STATUS, 32'h4000_0000, value, status, 4'b1000);
    if (status != 0)
      env.fail($sformatf("clearing Secondary Status of bridge %0d got status %0d", p, status));
  endtask

  task run_case(string label, bit upstream_enable, bit downstream_enable, int p);
    bit forwarded = upstream_enable && downstream_enable;
    int forwarded_before;
    begin_case(label);
    serr_enable(0, upstream_enable);
    serr_enable(p, downstream_enable);
    forwarded_before = env.agents[0].messages.size();
    send_errors(p, forwarded);
    if (forwarded && env.agents[0].messages.size() - forwarded_before != 3)
      env.fail($sformatf(
               "the root received %0d of 3 ERR messages",
               env.agents[0].messages.size() - forwarded_before
               ));
    check_received_error(p);
  endtask

  task run();
    bit up;

    set_partner_credits(8, 64, 8, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);
    clear_error_counters();

    run_case("SERR# Enable clear in both bridges: port 1 ERR messages are dropped", 0, 0, 1);
    run_case("SERR# Enable set upstream only: port 2 ERR messages are dropped", 1, 0, 2);
    run_case("SERR# Enable set in bridge 1 only: port 1 ERR messages are dropped", 0, 1, 1);
    run_case("SERR# Enable set in both bridges: port 1 ERR messages reach the root", 1, 1, 1);
    run_case("SERR# Enable set in both bridges: port 2 ERR messages reach the root", 1, 1, 2);

    begin_case("ERR_COR alone sets no Received System Error");
    env.partners[1].send(pza_tlp::message(3'b000, 8'h30, env.agents[1].requester(), '{}));
    env.drain(5000);
    check_received_error(1);
    env.drain(5000);
    check_error_counters();
  endtask
endclass
