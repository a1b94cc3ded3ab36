// Message header rules, Set_Slot_Power_Limit and locked reads

class tb_header_rules extends pza_test_base;
  localparam bit [11:0] COUNT_BASE = 12'h400;

  pza_counter_model counters = new();

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_header_rules", test_env, test_apb);
  endfunction

  // Clear the error counters of the active ports and the model's counts
  task clear_error_counters();
    bit slave_error;
    for (int p = 0; p < env.model.num_active(); p++)
      for (int k = 0; k < 15; k++)
        apb.write(COUNT_BASE + 12'(128 * p) + 12'h20 + 12'(4 * k), 32'h0, slave_error);
    counters.clear();
  endtask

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

  // Send one posted TLP unless the model routes it other than the case says
  task send_checked(string label, int ingress, pza_tlp tlp, string reason);
    pza_route route = env.model.route(ingress, tlp.copy());
    if (route.reason != reason) begin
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
    progress($sformatf("%s sent from port %0d", label, ingress));
    env.wait_cycles(8);
  endtask

  function pza_tlp message(int ingress, bit [2:0] routing, bit [7:0] code, bit [2:0] tc,
                           bit [31:0] data[$] = '{});
    pza_tlp tlp = pza_tlp::message(routing, code, env.agents[ingress].requester(), data);
    tlp.tc = tc;
    return tlp;
  endfunction

  // Compare the captured Slot Power Limit of the upstream bridge with the model
  task check_power_limit(string label);
    bit [31:0] value;
    config_read(0, bridge_target(0), 12'h04C, value);
    if (!env.model.power_limit_captured || value[25:18] != env.model.power_limit_value ||
        value[27:26] != env.model.power_limit_scale)
      env.fail($sformatf(
               "%s: Device Capabilities %08x, the model holds value %02x scale %0d",
               label,
               value,
               env.model.power_limit_value,
               env.model.power_limit_scale
               ));
    progress($sformatf("%s: Device Capabilities %08x", label, value));
  endtask

  // Send a Memory Read Lock from the root and compare its answer's Type with the model's
  task locked_read(string label, bit [63:0] address);
    pza_tlp request, completion;
    pza_route route;
    request = pza_tlp::mem_read(address, 1, root_id, env.agents[0].allocate_tag());
    request.kind = 5'b00001;
    route = env.model.route(0, request.copy());
    if (route.outcome != OUT_ANSWER || route.answer.status != 3'b001) begin
      env.fail($sformatf("case %s: the model does not answer %s with UR", label, request.describe()
               ));
      return;
    end
    counters.count(env.model, 0, request, route);
    env.agents[0].request(request);
    env.wait_completion(env.agents[0], request, 5000, completion);
    if (completion == null)
      env.fail($sformatf("case %s: no answer to %s", label, request.describe()));
    else if (completion.kind != route.answer.kind || completion.status != route.answer.status)
      env.fail($sformatf(
               "case %s: answer Type %05b status %0d, the model sends Type %05b status %0d",
               label,
               completion.kind,
               completion.status,
               route.answer.kind,
               route.answer.status
               ));
    else progress($sformatf("%s answered with Type %05b", label, completion.kind));
  endtask

  task run();
    bit up;
    string tc_rule;
    bit [15:0] port1_bus = {port_bus(1), 8'h00};
    pza_tlp tlp;

    tc_rule = {
      "Malformed: INTx, power management, error, Set_Slot_Power_Limit or Unlock message",
      " with TC other than 0"
    };
    set_partner_credits(16, 128, 16, 128);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);
    clear_error_counters();

    begin_case("messages that must use traffic class 0");
    send_checked("ERR_NONFATAL with TC 2", 1, message(1, 3'b000, 8'h31, 3'd2), tc_rule);
    send_checked("PM_PME with TC 1", 1, message(1, 3'b000, 8'h18, 3'd1), tc_rule);
    send_checked("Assert_INTA with TC 3", 1, message(1, 3'b100, 8'h20, 3'd3), tc_rule);
    send_checked("Set_Slot_Power_Limit with TC 1", 0, message(
                 0, 3'b100, 8'h50, 3'd1, '{32'h4401_0000}), tc_rule);
    send_checked("Unlock with TC 5", 0, message(0, 3'b011, 8'h00, 3'd5), tc_rule);
    env.drain(10000);

    begin_case("messages with reserved routing are consumed");
    send_checked("Vendor_Defined Type 1 with routing 110", 0, message(0, 3'b110, 8'h7F, 3'd0),
                 "reserved message routing");
    send_checked("Vendor_Defined Type 1 with routing 111", 0, message(0, 3'b111, 8'h7F, 3'd0),
                 "reserved message routing");
    send_checked("Vendor_Defined Type 1 with routing 110", 1, message(1, 3'b110, 8'h7F, 3'd0),
                 "reserved message routing");
    send_checked("Vendor_Defined Type 1 with routing 111", 1, message(1, 3'b111, 8'h7F, 3'd0),
                 "reserved message routing");
    env.drain(10000);

    begin_case("messages that fail routing log an Unsupported Request");
    tlp = message(1, 3'b010, 8'h7E, 3'd0);
    tlp.completer_id = port1_bus;
    send_checked("Vendor_Defined Type 0 by ID to its own bus", 1, tlp,
                 "by ID back to its own port");
    tlp = message(1, 3'b001, 8'h7F, 3'd0);
    tlp.address = port_memory_base(1) + 64'h100;
    send_checked("Vendor_Defined Type 1 by address into its own window", 1, tlp,
                 "claimed by its own bridge");
    env.drain(10000);

    begin_case("a poisoned Set_Slot_Power_Limit changes nothing");
    send_checked("Set_Slot_Power_Limit value 0x45 scale 1", 0, message(
                 0, 3'b100, 8'h50, 3'd0, '{32'h4501_0000}), "Set_Slot_Power_Limit captured");
    env.drain(5000);
    check_power_limit("after Set_Slot_Power_Limit");
    tlp = message(0, 3'b100, 8'h50, 3'd0, '{32'h4602_0000});
    tlp.ep = 1;
    send_checked("poisoned Set_Slot_Power_Limit value 0x46 scale 2", 0, tlp,
                 "poisoned Set_Slot_Power_Limit");
    env.drain(5000);
    check_power_limit("after the poisoned Set_Slot_Power_Limit");

    begin_case("Memory Read Lock is answered with CplLk");
    locked_read("MRdLk into the window of port 1", port_memory_base(1) + 64'h40);
    locked_read("MRdLk to an address no bridge claims", 64'h0000_0000_F000_0000);
    env.drain(10000);

    begin_case("traffic after the header cases");
    for (int i = 0; i < 8; i++) begin
      void'(env.agents[0].write(port_memory_base(2) + 64'(64 * i), 16));
      void'(env.agents[1].read(64'h1000_0000 + 64'(64 * i), 4));
    end
    env.drain(20000);
    check_error_counters();
  endtask
endclass
