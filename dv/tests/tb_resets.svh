// Core and APB resets, alone and in mid-traffic

class tb_resets extends pza_test_base;
  localparam bit [11:0] ID = 12'h000;
  localparam bit [11:0] STRAP = 12'h004;
  localparam bit [11:0] TRACKER_TIMEOUT = 12'h010;
  localparam bit [11:0] P2P_MASK = 12'h0C0;
  localparam bit [11:0] UNMAPPED = 12'h01C;

  function new(pza_env test_env, pza_apb test_apb);
    super.new("tb_resets", test_env, test_apb);
  endfunction

  task check_register(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    bit slave_error;
    apb.read(address, value, slave_error);
    if (slave_error || value != expected)
      env.fail($sformatf(
               "%s reads %08x (PSLVERR %0d), expected %08x", what, value, slave_error, expected));
  endtask

  task traffic(int count);
    for (int i = 0; i < count; i++) begin
      while (env.partners[0].tx_queue.size() > 8 || env.partners[1].tx_queue.size() > 8)
      env.wait_cycles(1);
      void'(env.agents[0].write(port_memory_base(1 + i % 2) + 64'(64 * i), 16));
      void'(env.agents[0].read(port_memory_base(1 + i % 2) + 64'(64 * i), 16));
      void'(env.agents[1].write(64'h1000_0000 + 64'(64 * i), 16));
    end
  endtask

  task run();
    bit up;
    bit [31:0] value;
    bit slave_error;
    bit [31:0] active_bits = 0;

    for (int p = 0; p < 9; p++) if (env.model.active(p)) active_bits[16+p] = 1;
    progress("APB registers after reset, and an unmapped address");
    check_register(ID, 32'h505A_0100, "ID");
    check_register(STRAP, active_bits | 32'(env.lane_mode), "STRAP");
    check_register(TRACKER_TIMEOUT, 32'h0000_FFFF, "TRACKER_TIMEOUT");
    check_register(P2P_MASK + 12'd4, 32'h0000_01FF, "P2P_MASK[1]");
    apb.read(UNMAPPED, value, slave_error);
    if (!slave_error || value != 0)
      env.fail($sformatf("unmapped read gives %08x without PSLVERR", value));
    apb.write(TRACKER_TIMEOUT, 32'h0000_1234, slave_error);
    check_register(TRACKER_TIMEOUT, 32'h0000_1234, "TRACKER_TIMEOUT after a write");

    set_partner_credits(8, 64, 4, 64);
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    env.drain(20000);

    progress("APB reset alone in mid-traffic: traffic and registers are untouched");
    fork
      traffic(100);
      begin
        env.wait_cycles(300);
        env.apb_reset_request = 1;
        env.wait_cycles(60);
        env.apb_reset_request = 0;
        check_register(TRACKER_TIMEOUT, 32'h0000_1234,
                       "TRACKER_TIMEOUT in the first access after an APB reset");
      end
    join
    env.drain(40000);

    progress("core reset in mid-traffic; APB accesses during it end with PSLVERR");
    fork
      traffic(100);
      begin
        env.wait_cycles(400);
        env.core_reset_begin();
      end
    join_any
    disable fork;
    env.wait_cycles(30);
    apb.read(ID, value, slave_error);
    if (!slave_error || value != 0)
      env.fail($sformatf("APB read during core reset gives %08x, PSLVERR %0d", value, slave_error));
    env.core_reset_request = 0;

    // Until the release has crossed into pclk an access may still end with PSLVERR, and then reads zero
    progress("first APB access after the core reset, then the registers are back at reset values");
    apb.read(ID, value, slave_error);
    if (slave_error ? value != 0 : value != 32'h505A_0100)
      env.fail($sformatf(
               "first APB read after the core reset gives %08x with PSLVERR %0d", value, slave_error
               ));
    check_register(ID, 32'h505A_0100, "ID after the core reset");
    check_register(TRACKER_TIMEOUT, 32'h0000_FFFF, "TRACKER_TIMEOUT after the core reset");
    bring_up(up);
    if (!up) return;
    enumerate();
    if (!enumerated) return;
    traffic(100);
    env.drain(40000);
  endtask
endclass
