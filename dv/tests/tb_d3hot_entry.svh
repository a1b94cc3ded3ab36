// Upstream bridge into D3hot and back

class tb_d3hot_entry extends pza_test_base;
  localparam bit [11:0] PMCSR = 12'h044;
  localparam int ENTER_LIMIT = 2000;
  localparam int L1_CYCLES = 600;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_d3hot_entry", test_env, test_apb);
  endfunction

  // Write PowerState of the upstream bridge and wait for the completion
  task set_power_state(bit [1:0] state, output longint completed);
    bit [31:0] ignored;
    bit [ 2:0] status;
    config_access(1, 0, bridge_target(0), PMCSR, {30'd0, state}, ignored, status, 4'b0001);
    completed = env.cycle;
    if (status != 0)
      env.fail($sformatf("PowerState %0d write completed with status %0d", state, status));
    else progress($sformatf("PowerState %0d write completed", state));
  endtask

  task run();
    bit up;
    longint completed;
    longint entered;
    int enters_before;
    int received_before;
    bit [11:0] acked_at_entry;
    bit [11:0] completion_seq;
    int waited;

    set_partner_credits(4, 16, 2, 16);
    set_ack_delay(0, 20);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    begin_case("root puts the upstream bridge in D3hot");
    enters_before = env.partners[0].pm_enter_l1_cycles.size();
    set_power_state(2'd3, completed);
    completion_seq = env.partners[0].next_rx_seq - 1'b1;
    if (env.partners[0].pm_enter_l1_cycles.size() > enters_before)
      env.fail($sformatf(
               "PM_Enter_L1 at cycle %0d, before the completion of the write that set D3hot",
               env.partners[0].pm_enter_l1_cycles[enters_before]
               ));

    // Wait for PM_Enter_L1, which must follow the Ack of the completion
    waited = 0;
    while (env.partners[0].pm_enter_l1_cycles.size() == enters_before && waited < ENTER_LIMIT) begin
      acked_at_entry = env.partners[0].last_ack_sent;
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[0].pm_enter_l1_cycles.size() == enters_before) begin
      env.fail($sformatf("no PM_Enter_L1 within %0d cycles of D3hot", ENTER_LIMIT));
    end else begin
      entered = env.partners[0].pm_enter_l1_cycles[enters_before];
      progress($sformatf(
               "PM_Enter_L1 %0d cycles after the completion, which the root acknowledged as %0d",
               entered - completed,
               acked_at_entry
               ));
      if (12'(acked_at_entry - completion_seq) >= 12'd2048)
        env.fail($sformatf(
                 "PM_Enter_L1 before the root acknowledged the completion (sequence %0d, last Ack %0d)",
                 completion_seq,
                 acked_at_entry
                 ));
    end

    // Hold D3hot with PM_Enter_L1 unanswered
    received_before = env.partners[0].tlps_received;
    env.wait_cycles(L1_CYCLES);
    progress($sformatf(
             "%0d PM_Enter_L1 at the root while in D3hot",
             env.partners[0].pm_enter_l1_cycles.size() - enters_before
             ));
    if (env.partners[0].tlps_received != received_before)
      env.fail("the upstream port sent a TLP while asking for L1");

    begin_case("root returns the upstream bridge to D0");
    set_power_state(2'd0, completed);
    env.drain(20000);

    begin_case("writes and reads to every port after D0");
    for (int p = 1; p < env.model.num_active(); p++) begin
      void'(env.agents[0].write(port_memory_base(p) + 64'h20000, 16));
      void'(env.agents[0].read(port_memory_base(p) + 64'h20000, 16));
      void'(env.agents[p].write(64'h1000_0000 + 64'(p) * 64'h1000, 8));
    end
    env.drain(20000);
  endtask
endclass
