// Reads booked to a port that goes down

class tb_lost_request extends pza_test_base;
  localparam bit [11:0] CONTAIN_TRIGGER = 12'h008;
  localparam bit [11:0] CONTAIN_RELEASE = 12'h00C;
  localparam bit [11:0] CONTAIN_STATUS = 12'h080;
  localparam int ANSWER_LIMIT = 4000;
  localparam int SURPRISE_LIMIT = 20000;
  localparam int DELIVERED_READS = 8;
  localparam int STAGED_READS = 48;
  localparam int STAGE_CYCLES = 1500;
  localparam int STREAM_LEAD = 100;
  localparam int STREAM_TAIL = 60;
  int victim = 2;
  int neighbor = 1;
  bit streaming;
  pza_tlp streamed[$];

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_lost_request", test_env, test_apb);
  endfunction

  function bit [63:0] read_address(int round, int index);
    return port_memory_base(victim) + 64'h0020_0000 + 64'(round) * 64'h1_0000 + 64'(64 * index);
  endfunction

  // Completions the root received for one read
  function int answers_of(pza_tlp read, output pza_tlp answer);
    int count = 0;
    answer = null;
    foreach (env.agents[0].completions[i])
    if (env.agents[0].completions[i].tag == read.tag) begin
      count++;
      answer = env.agents[0].completions[i];
    end
    return count;
  endfunction

  function int unanswered(pza_tlp reads[$]);
    int count = 0;
    pza_tlp answer;
    foreach (reads[i]) if (answers_of(reads[i], answer) == 0) count++;
    return count;
  endfunction

  // Wait until every read has an answer or the bound passes; return the cycles, -1 past the bound
  task wait_answers(pza_tlp reads[$], int limit, output longint cycles);
    longint start = env.cycle;
    cycles = -1;
    while (env.cycle - start <= limit) begin
      if (unanswered(reads) == 0) begin
        cycles = env.cycle - start;
        return;
      end
      env.wait_cycles(1);
    end
  endtask

  // Every read needs exactly one answer. A read the egress had sent needs the tracker's completer
  // abort, and any other read may get either that or the ingress bridge's Unsupported Request.
  function void check_answers(pza_tlp delivered[$], pza_tlp staged[$], string how);
    int unsupported = 0;
    int aborted = 0;
    pza_tlp reads[$];
    foreach (delivered[i]) reads.push_back(delivered[i]);
    foreach (staged[i]) reads.push_back(staged[i]);
    foreach (reads[i]) begin
      pza_tlp answer;
      int count = answers_of(reads[i], answer);
      bit was_delivered = i < delivered.size();
      if (count == 0) begin
        env.fail($sformatf("%s: %s never answered", how, reads[i].describe()));
        continue;
      end
      if (count > 1)
        env.fail($sformatf("%s: %s answered %0d times", how, reads[i].describe(), count));
      if (answer.status == 3'b100 && answer.completer_id == env.model.bridge_id(victim)) aborted++;
      else if (!was_delivered && answer.status == 3'b001 &&
               answer.completer_id == env.model.bridge_id(
              0
          ))
        unsupported++;
      else
        env.fail($sformatf(
                 "%s: %s answered with status %0d from %04x, expected %s",
                 how,
                 reads[i].describe(),
                 answer.status,
                 answer.completer_id,
                 was_delivered ? $sformatf(
                     "completer abort from %04x", env.model.bridge_id(victim)
                 ) : "Unsupported Request or completer abort"
                 ));
    end
    progress($sformatf(
             "%s: %0d reads answered with Unsupported Request, %0d with completer abort, of %0d",
             how,
             unsupported,
             aborted,
             reads.size()
             ));
  endfunction

  // Send reads the victim takes and holds, then reads that wait in the switch behind transmit
  // ready held low, with reads to the neighbor between them
  task load_victim(int round, output pza_tlp delivered[$], output pza_tlp staged[$]);
    int received_before = env.partners[victim].tlps_received;
    int waited = 0;
    env.agents[victim].hold_answers = 1;
    for (int i = 0; i < DELIVERED_READS; i++)
      delivered.push_back(env.agents[0].read(read_address(round, i), 16));
    while (env.partners[victim].tlps_received - received_before < DELIVERED_READS && waited < 3000)
    begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.partners[victim].tlps_received - received_before < DELIVERED_READS)
      env.fail($sformatf(
               "port %0d took %0d of %0d reads within 3,000 cycles",
               victim,
               env.partners[victim].tlps_received - received_before,
               DELIVERED_READS
               ));
    progress($sformatf(
             "port %0d holds %0d reads; its transmit ready goes low", victim, DELIVERED_READS));

    env.hold_tx_ready[victim] = 1;
    received_before = env.partners[victim].tlps_received;
    env.wait_cycles(20);
    for (int i = 0; i < STAGED_READS; i++) begin
      staged.push_back(env.agents[0].read(read_address(round, DELIVERED_READS + i), 16));
      if (i % 4 == 0)
        void'(env.agents[0].read(port_memory_base(neighbor) + 64'h0010_0000 + 64'(64 * i), 16));
      env.wait_cycles(4);
    end
    env.wait_cycles(STAGE_CYCLES);
    progress($sformatf(
             "%0d reads sent to port %0d behind its held transmit ready, %0d reached it",
             STAGED_READS,
             victim,
             env.partners[victim].tlps_received - received_before
             ));
  endtask

  // Keep reads to the victim coming, so some are crossing when the port goes down
  task stream_reads(int round);
    int i = 0;
    while (streaming) begin
      streamed.push_back(env.agents[0].read(
                         read_address(round, DELIVERED_READS + STAGED_READS + i++), 16));
      env.wait_cycles(4);
    end
  endtask

  // Take the victim down by losing its link or by containment. Transmit ready is released
  // lead cycles before, or held through it when lead is negative.
  task take_down(int round, bit by_containment, int lead);
    pza_tlp delivered[$], staged[$], reads[$];
    string how = by_containment ? "containment" : "surprise down";
    longint cycles, start;
    bit [31:0] value;
    bit slave_error;
    begin_case($sformatf(
               "round %0d: %s of port %0d with reads booked to it, transmit ready %s",
               round,
               how,
               victim,
               lead < 0 ? "held" : $sformatf(
                   "released %0d cycles before", lead
               )
               ));
    env.agents[0].completions.delete();
    streamed.delete();
    load_victim(round, delivered, staged);

    streaming = 1;
    fork
      stream_reads(round);
    join_none
    env.wait_cycles(STREAM_LEAD);
    if (lead >= 0) begin
      env.hold_tx_ready[victim] = 0;
      env.wait_cycles(lead);
    end

    start = env.cycle;
    if (by_containment) begin
      progress($sformatf("containment of port %0d by software", victim));
      env.scoreboard.port_down(victim, '{});
      apb.write(CONTAIN_TRIGGER, 32'(1) << victim, slave_error);
      if (slave_error) env.fail("CONTAIN_TRIGGER write ended with PSLVERR");
    end else begin
      progress($sformatf("port %0d link lost", victim));
      env.hold_link_down[victim] = 1;
      env.wait_cycles(4);
    end
    env.hold_tx_ready[victim] = 0;
    env.wait_cycles(STREAM_TAIL);
    streaming = 0;
    env.wait_cycles(1);
    foreach (delivered[i]) reads.push_back(delivered[i]);
    foreach (staged[i]) reads.push_back(staged[i]);
    foreach (streamed[i]) staged.push_back(streamed[i]);
    foreach (streamed[i]) reads.push_back(streamed[i]);

    // Containment must answer within its bound; a surprise down is given longer
    wait_answers(reads, (by_containment ? ANSWER_LIMIT : SURPRISE_LIMIT) - int'(env.cycle - start),
                 cycles);
    if (cycles < 0 && by_containment)
      env.fail($sformatf(
               "%0d of %0d reads unanswered %0d cycles after the trigger, the limit is %0d",
               unanswered(
                   reads
               ),
               reads.size(),
               env.cycle - start,
               ANSWER_LIMIT
               ));
    else if (cycles < 0)
      progress($sformatf(
               "%0d of %0d reads unanswered %0d cycles after the link loss",
               unanswered(
                   reads
               ),
               reads.size(),
               env.cycle - start
               ));
    else progress($sformatf("every read answered %0d cycles after the %s", env.cycle - start, how));
    if (by_containment) begin
      apb.read(CONTAIN_STATUS + 12'(4 * victim), value, slave_error);
      progress($sformatf("CONTAIN_STATUS[%0d] %08x", victim, value));
      if (value[0] != 1 || value[2:1] != 2'd3)
        env.fail($sformatf("CONTAIN_STATUS %08x, expected triggered by software", value));
    end

    // Look for late duplicates before the check
    env.wait_cycles(1000);
    check_answers(delivered, staged, $sformatf("%s, round %0d", how, round));

    // Bring the victim back
    if (by_containment) begin
      apb.write(CONTAIN_RELEASE, 32'(1) << victim, slave_error);
      if (slave_error) env.fail("CONTAIN_RELEASE write ended with PSLVERR");
      env.wait_cycles(300);
    end else env.hold_link_down[victim] = 0;
    env.agents[victim].hold_answers = 0;
    env.wait_link_active(20000);
    env.wait_cycles(300);
    env.port_settled(victim);
    env.drain(20000);
  endtask

  task run();
    bit up;
    int leads[8] = '{-1, 0, 1, 2, 3, 5, 9, 14};
    begin_case("bring-up and enumeration");
    env.scoreboard.require_tracker_answers = 1;
    set_partner_credits(64, 256, 64, 256);
    set_ack_delay(0, 8);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    foreach (leads[i]) take_down(i, 0, leads[i]);
    foreach (leads[i]) take_down(8 + i, 1, leads[i]);

    begin_case($sformatf("port %0d carries reads again", victim));
    for (int i = 0; i < 16; i++) void'(env.agents[0].read(read_address(16, i), 16));
    env.drain(20000);
  endtask
endclass
