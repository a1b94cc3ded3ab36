// Full tracker and age-out

class tb_cover_tracker extends pza_test_base;
  localparam bit [11:0] TRACKER_TIMEOUT = 12'h010;
  localparam bit [11:0] IRQ_STATUS = 12'h014;
  localparam int TRACKER_ENTRIES = 256;
  localparam int READS = 320;
  localparam int WRITES = 32;
  localparam int TARGET_PORT = 2;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_cover_tracker", test_env, test_apb);
  endfunction

  task run();
    bit up;
    bit [31:0] value;
    bit slave_error;
    int waited;
    int writes_before;
    int held;

    set_partner_credits(16, 64, 8, 64);
    env.partners[0].pass_blocked = 1;
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    // Fill the tracker of port 2 with reads its endpoint holds
    begin_case($sformatf(
               "%0d root reads to port %0d, whose endpoint holds every answer", READS, TARGET_PORT
               ));
    env.agents[TARGET_PORT].hold_answers = 1;
    for (int i = 0; i < READS; i++)
      void'(env.agents[0].read(port_memory_base(TARGET_PORT) + 64'(64 * i), 1));
    waited = 0;
    while (env.agents[TARGET_PORT].held_answers.size() < TRACKER_ENTRIES && waited < 40000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    env.wait_cycles(1000);
    held = env.agents[TARGET_PORT].held_answers.size();
    progress($sformatf("port %0d holds %0d reads after %0d cycles", TARGET_PORT, held, waited + 1000
             ));
    if (held != TRACKER_ENTRIES)
      env.fail($sformatf(
               "port %0d received %0d reads with its tracker full, expected %0d",
               TARGET_PORT,
               held,
               TRACKER_ENTRIES
               ));

    // Posted writes to the port go on while its tracker is full
    begin_case($sformatf(
               "%0d root writes to port %0d while its tracker is full", WRITES, TARGET_PORT));
    writes_before = env.agents[TARGET_PORT].writes_received;
    for (int i = 0; i < WRITES; i++)
      void'(env.agents[0].write(port_memory_base(TARGET_PORT) + 64'h0010_0000 + 64'(64 * i), 16));
    waited = 0;
    while (env.agents[TARGET_PORT].writes_received - writes_before < WRITES && waited < 5000) begin
      env.wait_cycles(10);
      waited += 10;
    end
    progress($sformatf(
             "%0d of %0d writes arrived in %0d cycles",
             env.agents[TARGET_PORT].writes_received - writes_before,
             WRITES,
             waited
             ));
    if (env.agents[TARGET_PORT].writes_received - writes_before < WRITES)
      env.fail("posted writes stalled behind a full tracker");
    if (env.agents[TARGET_PORT].held_answers.size() != TRACKER_ENTRIES)
      env.fail("a read passed the full tracker");

    // Entries age out after one unit of 1,024 cycles, freeing room for the remaining reads
    begin_case("TRACKER_TIMEOUT set to 1,024 cycles, so the held entries age out");
    apb.write(TRACKER_TIMEOUT, 32'h0000_0001, slave_error);
    if (slave_error) env.fail("TRACKER_TIMEOUT write ended with PSLVERR");
    env.wait_cycles(5000);
    apb.read(IRQ_STATUS, value, slave_error);
    progress($sformatf(
             "IRQ_STATUS %08x, port %0d holds %0d reads",
             value,
             TARGET_PORT,
             env.agents[TARGET_PORT].held_answers.size()
             ));
    if (slave_error || !value[16+TARGET_PORT])
      env.fail($sformatf("IRQ_STATUS reads %08x, expected AGE_OUT of port %0d", value, TARGET_PORT
               ));
    if (env.agents[TARGET_PORT].held_answers.size() != READS)
      env.fail("the reads behind the full tracker did not reach the port after the age-out");

    // Answer everything; completions need no tracker entry to be routed
    begin_case("the endpoint answers every held read");
    apb.write(TRACKER_TIMEOUT, 32'h0000_FFFF, slave_error);
    apb.write(IRQ_STATUS, 32'h01FE_01FE, slave_error);
    env.agents[TARGET_PORT].release_answers();
    env.drain(40000);
    apb.read(IRQ_STATUS, value, slave_error);
    if (value[24:17] != 0) env.fail($sformatf("IRQ_STATUS reads %08x after its clear", value));
  endtask
endclass
