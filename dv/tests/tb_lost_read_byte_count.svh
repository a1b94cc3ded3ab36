// Completer abort of a read partly completed before its port went down

class tb_lost_read_byte_count extends pza_test_base;
  localparam int VICTIM = 1;
  localparam int READ_BYTES = 4096;
  localparam int OFFSET_BYTES = 32;
  localparam int CHUNK_BYTES = 256;
  localparam int MAX_SENT = 5;
  localparam int ANSWER_LIMIT = 4000;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_lost_read_byte_count", test_env, test_apb);
  endfunction

  function int completions_for(pza_tlp read);
    int count = 0;
    foreach (env.agents[0].completions[i])
    if (env.agents[0].completions[i].tag == read.tag) count++;
    return count;
  endfunction

  // Read from offset bytes into a 4 KiB page to its end
  task lost_read(int sent, int offset);
    pza_tlp read;
    pza_tlp answer;
    bit [63:0] address = port_memory_base(
        VICTIM
    ) + 64'h0060_0000 + 64'(sent) * 64'h1000 + 64'(offset);
    int owed = READ_BYTES - offset;
    bit [6:0] owed_address = 7'(address);
    int waited = 0;

    begin_case($sformatf(
               "%0d-byte read to port %0d, %0d completions of %0d bytes before its link drops",
               READ_BYTES - offset,
               VICTIM,
               sent,
               CHUNK_BYTES
               ));
    env.agents[0].completions.delete();
    env.agents[VICTIM].hold_answers = 1;
    read = env.agents[0].read(address, (READ_BYTES - offset) / 4);
    while (env.agents[VICTIM].held_answers.size() < READ_BYTES / CHUNK_BYTES && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.agents[VICTIM].held_answers.size() != READ_BYTES / CHUNK_BYTES) begin
      env.fail($sformatf(
               "port %0d holds %0d completions of the read, expected %0d",
               VICTIM,
               env.agents[VICTIM].held_answers.size(),
               READ_BYTES / CHUNK_BYTES
               ));
      return;
    end

    // Send the first completions and wait until the root has them and the switch acknowledged them
    // Work out what the read still owes from the fields of the completions sent
    for (int i = 0; i < sent; i++) begin
      pza_tlp completion = env.agents[VICTIM].held_answers[i];
      int bytes = 4 * completion.payload.size() - int'(completion.lower_address[1:0]);
      owed -= bytes;
      owed_address = 7'(int'(completion.lower_address) + bytes);
      env.partners[VICTIM].send(completion);
    end
    env.agents[VICTIM].held_answers.delete();
    waited = 0;
    while ((completions_for(
        read
    ) < sent || env.partners[VICTIM].replay_buffer.size() > 0) && waited < 3000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (completions_for(read) != sent)
      env.fail($sformatf("the root received %0d of %0d completions", completions_for(read), sent));

    // Drop the link and wait for the completer abort
    progress($sformatf("root holds %0d completions; dropping the link of port %0d", sent, VICTIM));
    env.hold_link_down[VICTIM] = 1;
    waited = 0;
    answer = null;
    while (answer == null && waited < ANSWER_LIMIT) begin
      foreach (env.agents[0].completions[i])
      if (env.agents[0].completions[i].tag == read.tag && env.agents[0].completions[i].status != 0)
        answer = env.agents[0].completions[i];
      env.wait_cycles(1);
      waited++;
    end
    if (answer == null) env.fail($sformatf("no completer abort within %0d cycles", ANSWER_LIMIT));
    else begin
      progress($sformatf(
               "completer abort with status %0d from %04x, Byte Count %0d, Lower Address %02x",
               answer.status,
               answer.completer_id,
               answer.byte_count,
               answer.lower_address
               ));
      if (answer.status != 3'b100 || answer.completer_id != env.model.bridge_id(VICTIM))
        env.fail($sformatf(
                 "answer has status %0d from %04x, expected completer abort from %04x",
                 answer.status,
                 answer.completer_id,
                 env.model.bridge_id(
                     VICTIM
                 )
                 ));
      if (answer.byte_count != 12'(owed) || answer.lower_address != owed_address)
        env.fail($sformatf(
                 "completer abort carries Byte Count %0d and Lower Address %02x, expected %0d and %02x",
                 answer.byte_count,
                 answer.lower_address,
                 owed,
                 owed_address
                 ));
    end

    // Bring the port back
    env.agents[VICTIM].hold_answers = 0;
    env.hold_link_down[VICTIM] = 0;
    env.wait_link_active(20000);
    env.wait_cycles(200);
    env.port_settled(VICTIM);
    env.drain(20000);
  endtask

  task run();
    bit up;
    begin_case("bring-up and enumeration");
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    for (int p = 0; p < 9; p++) env.agents[p].max_payload = CHUNK_BYTES;
    progress("Max_Payload_Size 256 bytes on every bridge");
    for (int p = 0; p < env.model.num_active(); p++)
      config_write(p != 0, bridge_target(p), 12'h050, 32'h0000_0830);
    env.drain(20000);

    for (int sent = 1; sent <= MAX_SENT; sent++) lost_read(sent, 0);

    // Start off the completion boundary, so the Lower Address owed differs from the read's own
    lost_read(1, OFFSET_BYTES);
  endtask
endclass
