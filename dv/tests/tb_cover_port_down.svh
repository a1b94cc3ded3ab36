// Port down with tracked requests and a TLP on the wire

class tb_cover_port_down extends pza_test_base;
  localparam int PORT = 1;
  localparam int HELD_READS = 4;
  localparam int ATTEMPTS = 4;
  localparam int ANSWER_LIMIT = 5000;
  bit streaming;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_cover_port_down", test_env, test_apb);
  endfunction

  function int delivered_to_port();
    int count = 0;
    foreach (env.scoreboard.delivered_np[key])
    if (env.scoreboard.delivered_np[key].egress == PORT) count++;
    return count;
  endfunction

  function int unanswered(pza_tlp reads[$]);
    int count = 0;
    foreach (reads[i])
    if (env.agents[0].outstanding.exists(
            int'(reads[i].tag)
        ) && env.agents[0].outstanding[int'(reads[i].tag)] == reads[i])
      count++;
    return count;
  endfunction

  // Keep the port sending 128-byte writes to the root until told to stop
  task stream_writes();
    int index = 0;
    while (streaming) begin
      if (env.partners[PORT].link_up && env.partners[PORT].tx_queue.size() < 4) begin
        void'(env.agents[PORT].write(
            64'h1000_0000 + 64'h0060_0000 + 64'(128 * (index % 1024)), 32
        ));
        index++;
      end
      env.wait_cycles(1);
    end
  endtask

  // Set or clear the cause; 0 is link loss, 1 Link Disable, 2 Secondary Bus Reset
  task apply_cause(int cause, bit set);
    case (cause)
      0: env.hold_link_down[PORT] = set;
      1: config_write(1, bridge_target(PORT), 12'h058, set ? 32'h0000_0010 : 32'h0);
      default: config_write(1, bridge_target(PORT), 12'h03C, set ? 32'h0040_0000 : 32'h0);
    endcase
  endtask

  task down_case(int cause, string what);
    pza_tlp reads[$];
    int mid_tlp_before;
    int tracked_before;
    int waited;
    bit reached = 0;

    for (int attempt = 0; attempt < ATTEMPTS && !reached; attempt++) begin
      begin_case($sformatf(
                 "%s of port %0d with %0d reads held and writes streaming, attempt %0d",
                 what,
                 PORT,
                 HELD_READS,
                 attempt
                 ));

      // Hold the endpoint's answers, so its tracker keeps the reads
      env.agents[PORT].hold_answers = 1;
      reads.delete();
      for (int i = 0; i < HELD_READS; i++)
      reads.push_back(env.agents[0].read(port_memory_base(PORT) + 64'(64 * i), 1));
      waited = 0;
      while (delivered_to_port() < HELD_READS && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      if (delivered_to_port() < HELD_READS) begin
        env.fail($sformatf(
                 "only %0d of %0d reads reached port %0d", delivered_to_port(), HELD_READS, PORT));
        return;
      end

      // Take the port down while it sends writes to the root
      mid_tlp_before = env.down_mid_tlp[PORT];
      tracked_before = env.down_tracked[PORT];
      streaming = 1;
      fork
        stream_writes();
      join_none
      env.wait_cycles(60);
      apply_cause(cause, 1);
      waited = 0;
      while (env.partners[PORT].link_up && waited < 2000) begin
        env.wait_cycles(1);
        waited++;
      end
      streaming = 0;
      env.wait_cycles(1);
      if (env.partners[PORT].link_up) env.fail($sformatf("the link of port %0d stayed up", PORT));
      progress($sformatf(
               "link down after %0d cycles, port-down samples with a TLP on the wire %0d, with tracked requests %0d",
               waited,
               env.down_mid_tlp[PORT] - mid_tlp_before,
               env.down_tracked[PORT] - tracked_before
               ));
      if (env.down_tracked[PORT] == tracked_before)
        env.fail("the port went down with no request to it tracked");

      // Every held read is answered while the port is down
      waited = 0;
      while (unanswered(
          reads
      ) > 0 && waited < ANSWER_LIMIT) begin
        env.wait_cycles(1);
        waited++;
      end
      progress(
          $sformatf(
          "%0d of %0d held reads unanswered after %0d cycles", unanswered(reads), HELD_READS, waited
          ));
      if (unanswered(reads) > 0)
        env.fail($sformatf(
                 "%0d reads held at port %0d got no completion within %0d cycles of its going down",
                 unanswered(
                     reads
                 ),
                 PORT,
                 ANSWER_LIMIT
                 ));

      // Bring the port back
      env.agents[PORT].hold_answers = 0;
      apply_cause(cause, 0);
      env.wait_link_active(20000);
      env.wait_cycles(200);
      env.port_settled(PORT);
      env.drain(40000);
      reached = env.down_mid_tlp[PORT] != mid_tlp_before;
    end
    if (!reached)
      env.fail($sformatf(
               "%s never met a TLP on the wire of port %0d in %0d attempts", what, PORT, ATTEMPTS));
  endtask

  task run();
    bit up;
    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    down_case(0, "link loss");
    down_case(1, "Link Disable");
    down_case(2, "Secondary Bus Reset");

    begin_case("traffic through the port after it is back");
    for (int i = 0; i < 20; i++) begin
      void'(env.agents[0].write(port_memory_base(PORT) + 64'(64 * i), 16));
      void'(env.agents[PORT].write(64'h1000_0000 + 64'(64 * i), 16));
    end
    env.drain(40000);
  endtask
endclass
