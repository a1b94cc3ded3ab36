// Stray and poisoned completions, Malformed I/O reads and messages by ID

class tb_corner_routing extends pza_test_base;
  localparam bit [11:0] COUNT_BASE = 12'h400;

  pza_counter_model counters = new();

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_corner_routing", test_env, test_apb);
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

  function bit [63:0] root_memory(int i);
    return 64'h1000_0000 + 64'(64 * i);
  endfunction

  // Send one TLP unless the model routes it other than the case says
  task send_checked(string label, int ingress, pza_tlp tlp, string reason, int egress = -1);
    pza_route route = env.model.route(ingress, tlp.copy());
    if (route.reason != reason || (egress >= 0 && (route.outcome != OUT_PORT || route.egress != egress)))
    begin
      env.fail($sformatf(
               "case %s: the model routes %s as '%s', the case needs '%s'",
               label,
               tlp.describe(),
               route.reason,
               reason
               ));
      return;
    end
    counters.count(env.model, ingress, tlp, route);
    env.partners[ingress].send(tlp);
    env.wait_cycles(8);
  endtask

  function pza_tlp id_message(int ingress, bit [15:0] target);
    pza_tlp tlp = pza_tlp::message(3'b010, 8'h7F, env.agents[ingress].requester(), '{});
    tlp.completer_id = target;
    return tlp;
  endfunction

  // Completion without data for a request that nobody made
  function pza_tlp stray_completion(bit [15:0] requester, bit [15:0] completer);
    pza_tlp request = pza_tlp::mem_read(0, 1, requester, 10'($urandom()));
    return pza_tlp::completion(request, completer, 3'b000, 12'd4, 7'd0, '{});
  endfunction

  // I/O read with Length or TC out of range
  function pza_tlp bad_io_read(bit [63:0] address, int length, bit [2:0] traffic_class);
    pza_tlp tlp = pza_tlp::mem_read(address, 1, root_id, env.agents[0].allocate_tag());
    tlp.kind = 5'b00010;
    tlp.length = 10'(length);
    tlp.last_be = length > 1 ? 4'hF : 4'h0;
    tlp.tc = traffic_class;
    return tlp;
  endfunction

  // Let the reads of one agent be answered with poisoned completions
  task poisoned_reads(int requester, int completer, bit [63:0] base);
    int poisoned = 0;
    pza_tlp reads[$];
    env.agents[completer].hold_answers = 1;
    for (int i = 0; i < 4; i++) reads.push_back(env.agents[requester].read(base + 64'(64 * i), 4));
    env.wait_cycles(400);
    foreach (env.agents[completer].held_answers[i]) begin
      pza_tlp answer = env.agents[completer].held_answers[i];
      answer.ep = 1;
      counters.count(env.model, completer, answer, env.model.route(completer, answer.copy()));
      poisoned++;
    end
    env.agents[completer].release_answers();
    env.drain(10000);
    progress($sformatf(
             "%0d poisoned completions from port %0d to port %0d", poisoned, completer, requester));
    if (poisoned != reads.size())
      env.fail($sformatf("port %0d held %0d answers to %0d reads", completer, poisoned, reads.size()
               ));
  endtask

  task run();
    bit up;
    bit [15:0] port1_bus = {port_bus(1), 8'h00};
    bit [15:0] port2_bus = {port_bus(2), 8'h00};

    set_partner_credits(8, 64, 8, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);
    clear_error_counters();

    begin_case("messages without data by ID to a peer, downstream and upstream");
    send_checked("Msg by ID to a peer", 1, id_message(1, port2_bus), "by ID to a peer", 2);
    send_checked("Msg by ID from port 2 to port 1", 2, id_message(2, port1_bus), "by ID to a peer",
                 1);
    send_checked("Msg by ID to port 1", 0, id_message(0, port1_bus), "by ID downstream", 1);
    send_checked("Msg by ID upstream", 2, id_message(2, 16'h0000), "by ID upstream", 0);
    env.drain(10000);

    begin_case("completions without data that match no request");
    send_checked("Cpl from the root to nobody", 0, stray_completion(16'hF000, root_id),
                 "unexpected completion");
    send_checked("Cpl to the internal bus", 1, stray_completion({internal_bus, 8'h00}, port1_bus),
                 "completion to the internal bus");
    send_checked("Cpl to its own bus", 2, stray_completion(port2_bus, port2_bus),
                 "by ID back to its own port");
    send_checked("Cpl to an unclaimed bus of the upstream bridge", 1, stray_completion(
                 {8'(port_bus(8) + 1), 8'h00}, port1_bus),
                 "bus of the upstream bridge, claimed by nobody");
    env.drain(10000);

    begin_case("I/O reads with Length 2 or TC 1 are Malformed and never answered");
    send_checked("IORd Length 2", 0, bad_io_read(64'h0000_1010, 2, 0),
                 "Malformed: I/O or configuration request with Length, TC or Attr out of range");
    send_checked("IORd TC 1", 0, bad_io_read(64'h0000_2010, 1, 1),
                 "Malformed: I/O or configuration request with Length, TC or Attr out of range");
    env.drain(10000);

    begin_case("poisoned completions in both directions");
    poisoned_reads(0, 1, port_memory_base(1) + 64'h2000);
    poisoned_reads(1, 0, root_memory(40));
    poisoned_reads(2, 1, port_memory_base(1) + 64'h3000);

    begin_case("traffic after the error cases");
    for (int i = 0; i < 8; i++) begin
      void'(env.agents[0].write(port_memory_base(2) + 64'(64 * i), 16));
      void'(env.agents[1].read(root_memory(80 + i), 4));
    end
    env.drain(20000);
    check_error_counters();
  endtask
endclass
