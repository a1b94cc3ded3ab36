// Idle latency of a 64-byte write from x16 to x16

// The total runs from the cycle the upstream rx stream presents the beat holding the write's
// sequence DW to the cycle the first beat of the write is offered on the tx stream of port 1. The
// latency monitor splits it into cut-through, queuing and fabric delay.
class tb_latency extends pza_test_base;
  int samples = 16;
  int limit   = 40;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_latency", test_env, test_apb);
  endfunction

  task run();
    bit up;
    longint total_min = -1, total_max = 0, sum = 0;
    int measured = 0;

    progress("partner credits infinite, immediate Acks");
    set_partner_credits(0, 0, 0, 0);
    set_ack_delay(0, 4);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress($sformatf("%0d isolated 64-byte writes from port 0 to port 1", samples));
    env.latency_split.measuring = 1;
    for (int i = 0; i < samples; i++) begin
      pza_tlp write;
      longint ingress_first, ingress_last, egress_first;
      string mode;
      env.wait_cycles(200);
      env.drain(5000);
      env.record_latency = 1;
      env.latency_tlp.delete();
      env.latency_egress_first.delete();
      write = env.agents[0].write(port_memory_base(1) + 64'(64 * i), 16);
      begin
        int waited = 0;
        while (env.latency_tlp.size() == 0 && waited < 2000) begin
          env.wait_cycles(1);
          waited++;
        end
      end
      env.record_latency = 0;
      if (env.latency_tlp.size() == 0) begin
        env.fail($sformatf("write %0d never reached port 1", i));
        break;
      end
      ingress_first = write.first_cycle;
      ingress_last  = write.last_cycle;
      egress_first  = env.latency_egress_first[0];
      if (env.latency_tlp[0].key() != write.key())
        env.fail("first TLP at port 1 is not the measured write");
      mode = egress_first <= ingress_last ? ", cut-through seen" : "";
      progress($sformatf(
               "sample %0d: total %0d cycles (ingress arrival span %0d, first egress beat %0d cycles after the last ingress beat%s)",
               i,
               egress_first - ingress_first,
               ingress_last - ingress_first,
               egress_first - ingress_last,
               mode
               ));
      if (egress_first - ingress_first > limit)
        env.fail(
            $sformatf(
            "sample %0d takes %0d cycles, the target is %0d", i, egress_first - ingress_first, limit
            ));
      if (total_min < 0 || egress_first - ingress_first < total_min)
        total_min = egress_first - ingress_first;
      if (egress_first - ingress_first > total_max) total_max = egress_first - ingress_first;
      sum += egress_first - ingress_first;
      measured++;
    end
    if (measured > 0)
      progress($sformatf(
               "latency over %0d samples: min %0d, mean %0.1f, max %0d cycles (target %0d)",
               measured,
               total_min,
               real'(sum) / measured,
               total_max,
               limit
               ));
    env.latency_split.measuring = 0;
    report_latency_split();

    // Check that the split adds up to the total seen at the ports
    begin
      pza_latency_split split = env.latency_split;
      longint parts = split.forward_sum[FC_P][0] + split.queue_sum[FC_P][0] + split.fabric_sum[FC_P][0];
      if (split.count[FC_P][0] != longint'(measured) || parts != sum)
        env.fail($sformatf(
                 "latency split covers %0d writes and %0d cycles, the ports saw %0d writes and %0d cycles",
                 split.count[FC_P][0],
                 parts,
                 measured,
                 sum
                 ));
    end
    if (measured != samples)
      env.fail($sformatf("%0d of %0d samples were measured", measured, samples));
    env.drain(20000);
  endtask
endclass
