// Surprise down in the middle of a cut-through TLP

class tb_surprise_down extends pza_test_base;
  localparam int FRAME_MATCHES = 0;
  localparam int FRAME_DIFFERS = 1;
  localparam int FRAME_GONE = 2;
  int rounds = 3;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_surprise_down", test_env, test_apb);
  endfunction

  // Compare the header of a nullified TLP the target saw with the TLP cut at port 1. The payload
  // of a nullified TLP is not specified. A DLLP in the same beat replaces the partner's frame, so
  // a frame of under five DWs is gone.
  function int frame_check(pza_tlp cut, dw_q_t frame, int cut_dws, output int compared);
    dw_q_t expected = cut.pack();
    int header_dws = cut.is_4dw() ? 4 : 3;
    compared = 0;
    if (frame.size() < 5) return FRAME_GONE;
    for (int i = 1; i < frame.size() - 1 && i <= header_dws && i < cut_dws; i++) begin
      if (frame[i] != expected[i-1]) return FRAME_DIFFERS;
      compared++;
    end
    return compared >= 3 ? FRAME_MATCHES : FRAME_DIFFERS;
  endfunction

  task run();
    bit up;
    int nullified_before;
    int nullified_seen;
    int compared;
    int cut_dws;
    int matched_rounds = 0;
    pza_tlp cut;
    bit matched;
    int target;
    int received_before;
    bit [63:0] base;

    set_partner_credits(0, 0, 0, 0);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    // Cut-through needs an ingress at least as fast as the egress
    target = env.model.port_width(1) >= env.model.port_width(0) ? 0 : 2;
    base   = target == 0 ? 64'h1000_0000 : port_memory_base(target) + 64'h0010_0000;
    progress($sformatf("Max_Payload_Size 512 bytes on ports 1 and %0d", target));
    config_write(1, bridge_target(1), 12'h050, 32'h0000_0850);
    config_write(target != 0, bridge_target(target), 12'h050, 32'h0000_0850);
    env.drain(20000);

    for (int round = 0; round < rounds; round++) begin
      begin_case($sformatf(
                 "round %0d: one 512-byte write from port 1 to port %0d into an idle switch, link lost late in it",
                 round,
                 target
                 ));
      nullified_before = env.partners[target].nullified_received;
      nullified_seen = nullified_before;
      received_before = env.partners[target].tlps_received;
      cut = null;
      matched = 0;
      env.partners[1].drop_link_after_dws = 100 + 8 * round;
      void'(env.agents[1].write(base + 64'h1000 * round, 128));

      // Watch the cut at port 1 and the nullified copy at the target
      for (int c = 0; c < 400; c++) begin
        env.wait_cycles(1);
        if (cut == null && env.partners[1].drop_link_now) begin
          cut = env.partners[1].last_owner;
          cut_dws = env.partners[1].current_tlp_dws;
          if (cut != null)
            progress($sformatf("port 1 link lost after %0d DWs of %s", cut_dws, cut.describe()));
        end
        if (env.partners[target].nullified_received != nullified_seen) begin
          nullified_seen = env.partners[target].nullified_received;
          if (cut != null) begin
            int outcome = frame_check(cut, env.partners[target].rx_frame, cut_dws, compared);
            if (outcome == FRAME_DIFFERS) matched = 0;
            else begin
              matched = 1;
              progress(
                  outcome == FRAME_MATCHES ? $sformatf(
                  "port %0d received it nullified, its %0d header DWs matching", target, compared
                  ) : $sformatf(
                  "port %0d received it nullified; a DLLP in the same beat hid its DWs", target));
            end
          end
        end
      end
      if (env.partners[target].tlps_received != received_before)
        env.fail($sformatf(
                 "round %0d: port %0d received %0d good TLPs while only the cut one was sent",
                 round,
                 target,
                 env.partners[target].tlps_received - received_before
                 ));

      progress($sformatf(
               "port %0d saw %0d nullified TLPs", target, nullified_seen - nullified_before));
      if (cut == null)
        env.fail($sformatf("round %0d: the link drop cut no TLP in the middle", round));
      else if (nullified_seen - nullified_before != 1)
        env.fail($sformatf(
                 "round %0d: port %0d saw %0d nullified TLPs, expected exactly the cut one",
                 round,
                 target,
                 nullified_seen - nullified_before
                 ));
      else if (!matched)
        env.fail($sformatf(
                 "round %0d: the nullified TLP at port %0d is not the one cut", round, target));
      else matched_rounds++;

      env.wait_link_active(20000);
      env.wait_cycles(300);
      env.port_settled(1);
      env.drain(20000);
    end
    if (matched_rounds != rounds)
      env.fail($sformatf(
               "%0d of %0d rounds cut a cut-through TLP that the egress ended bad",
               matched_rounds,
               rounds
               ));

    begin_case("traffic through port 1 after the link is back");
    for (int i = 0; i < 20; i++) begin
      void'(env.agents[1].write(base + 64'h0004_0000 + 64'(512 * i), 128));
      void'(env.agents[0].write(port_memory_base(1) + 64'(64 * i), 16));
    end
    env.drain(40000);
  endtask
endclass
