// Management register block test

module pza_mgmt_tb;
  import pza_pkg::*;

  // Register map as the specification gives it
  localparam logic [11:0] Id = 12'h000;
  localparam logic [11:0] Strap = 12'h004;
  localparam logic [11:0] ContainTrigger = 12'h008;
  localparam logic [11:0] ContainRelease = 12'h00C;
  localparam logic [11:0] TrackerTimeout = 12'h010;
  localparam logic [11:0] IrqStatus = 12'h014;
  localparam logic [11:0] IrqEnable = 12'h018;
  localparam logic [11:0] ContainMask = 12'h040;
  localparam logic [11:0] ContainStatus = 12'h080;
  localparam logic [11:0] P2pMask = 12'h0C0;
  localparam logic [11:0] CountBase = 12'h400;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n = 1'b1;
  logic presetn = 1'b1;
  int errors;
  int cycle;
  lane_mode_e strap_lane_mode;

  // Unit ports
  logic apb_psel;
  logic apb_penable;
  logic apb_pwrite;
  logic [11:0] apb_paddr;
  logic [31:0] apb_pwdata;
  logic [3:0] apb_pstrb;
  logic [31:0] apb_prdata;
  logic apb_pready;
  logic apb_pslverr;
  count_event_t [NUM_PORTS-1:0] ingress_count;
  count_event_t [NUM_PORTS-1:0] egress_count;
  error_event_t [NUM_PORTS-1:0] link_error;
  link_error_count_t [NUM_PORTS-1:0] link_error_count;
  error_event_t [NUM_PORTS-1:0] ingress_error;
  error_event_t [NUM_PORTS-1:0] hotplug_error;
  error_event_t [NUM_PORTS-1:0] cfg_error;
  error_event_t [NUM_PORTS-1:0] mgmt_hotplug_contain_mask;
  port_mask_t mgmt_hotplug_contain_trigger;
  port_mask_t mgmt_hotplug_contain_release;
  logic [15:0] mgmt_hotplug_tracker_timeout;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] mgmt_route_p2p_allow;
  contain_status_t [NUM_PORTS-1:0] hotplug_mgmt_status;
  port_mask_t hotplug_mgmt_contain_event;
  port_mask_t hotplug_mgmt_tracker_timeout_event;
  logic mgmt_irq;

  // Reference counters
  longint unsigned model_traffic[NUM_PORTS][4];
  longint unsigned model_error[NUM_PORTS][NUM_ERROR_KINDS];
  bit traffic_on;
  port_mask_t trigger_seen;
  port_mask_t release_seen;
  int trigger_pulses;
  int max_waits;

  // Clocks of unrelated periods
  int pclk_half = 7;
  int wait_limit;

  always #5 clk = ~clk;
  always #(pclk_half) pclk = ~pclk;

  pza_mgmt u_dut (.*);

  function automatic void fail(string message);
    $display("FAIL [%0d] %s", cycle, message);
    errors++;
  endfunction

  function automatic void progress(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic port_mask_t active_mask();
    return active_ports(lane_mode_normalize(strap_lane_mode));
  endfunction

  // Link errors of a kind that a beat can hold several of count by their number
  function automatic int unsigned link_events(error_event_t link_event, link_error_count_t count,
                                              int kind);
    error_event_t receiver_error = '{receiver_error: 1'b1, default: 1'b0};
    error_event_t bad_tlp = '{bad_tlp: 1'b1, default: 1'b0};
    error_event_t bad_dllp = '{bad_dllp: 1'b1, default: 1'b0};
    if (receiver_error[kind]) return count.receiver_error;
    if (bad_tlp[kind]) return count.bad_tlp;
    if (bad_dllp[kind]) return count.bad_dllp;
    return link_event[kind];
  endfunction

  // Random traffic and errors on every port, counted by the model for active ports
  always @(posedge clk) begin
    cycle <= cycle + 1;
    trigger_seen <= trigger_seen | mgmt_hotplug_contain_trigger;
    release_seen <= release_seen | mgmt_hotplug_contain_release;
    if (mgmt_hotplug_contain_trigger != '0) trigger_pulses <= trigger_pulses + 1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      count_event_t ingress_event;
      count_event_t egress_event;
      error_event_t link_event;
      link_error_count_t link_count;
      error_event_t ingress_error_event;
      error_event_t hotplug_event;
      error_event_t cfg_event;
      ingress_event = '0;
      egress_event = '0;
      link_event = '0;
      link_count = '0;
      ingress_error_event = '0;
      hotplug_event = '0;
      cfg_event = '0;
      if (traffic_on && rst_n) begin
        ingress_event = '{tlps: 4'($urandom_range(3)), dws: 6'($urandom_range(63))};
        egress_event = '{tlps: 4'($urandom_range(2)), dws: 6'($urandom_range(40))};
        link_event = error_event_t'($urandom_range(7) == 0 ? 15'($urandom) & 15'($urandom) : '0);
        if (link_event.receiver_error) link_count.receiver_error = 6'($urandom_range(63, 1));
        if (link_event.bad_tlp) link_count.bad_tlp = 6'($urandom_range(8, 1));
        if (link_event.bad_dllp) link_count.bad_dllp = 6'($urandom_range(16, 1));
        ingress_error_event =
            error_event_t'($urandom_range(7) == 0 ? 15'($urandom) & 15'($urandom) : '0);
        hotplug_event = error_event_t'($urandom_range(7) == 0 ? 15'($urandom) : '0);
        cfg_event = error_event_t'($urandom_range(15) == 0 ? 15'($urandom) : '0);
      end
      ingress_count[port] <= ingress_event;
      egress_count[port] <= egress_event;
      link_error[port] <= link_event;
      link_error_count[port] <= link_count;
      ingress_error[port] <= ingress_error_event;
      hotplug_error[port] <= hotplug_event;
      cfg_error[port] <= cfg_event;
      if (active_mask() [port]) begin
        model_traffic[port][0] += 64'(ingress_event.tlps);
        model_traffic[port][1] += 64'(egress_event.tlps);
        model_traffic[port][2] += 64'(ingress_event.dws);
        model_traffic[port][3] += 64'(egress_event.dws);
        for (int kind = 0; kind < NUM_ERROR_KINDS; kind++) begin
          model_error[port][kind] += 64'(link_events(
              link_event, link_count, kind
          )) + 64'(ingress_error_event[kind]) + 64'(hotplug_event[kind]) + 64'(cfg_event[kind]);
          if (model_error[port][kind] > 64'hFFFF_FFFF) model_error[port][kind] = 64'hFFFF_FFFF;
        end
      end
    end
  end

  // APB master
  task automatic apb_access(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strb,
                            output logic [31:0] rdata, output bit slverr, output int waits);
    @(posedge pclk);
    #1;
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = strb;
    @(posedge pclk);
    #1;
    apb_penable = 1'b1;
    if (apb_pready) fail($sformatf("access to %03x had no wait state", addr));
    waits = 0;
    do begin
      @(posedge pclk);
      #1;
      waits++;
    end while (!apb_pready && waits < 200);
    rdata  = apb_prdata;
    slverr = apb_pslverr;
    @(posedge pclk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    if (!apb_pready && waits >= 200) fail($sformatf("access to %03x never completed", addr));
    else if (waits > wait_limit) begin
      fail($sformatf("access to %03x took %0d pclk cycles", addr, waits));
    end
    if (waits > max_waits) max_waits = waits;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                           bit expect_error = 0);
    logic [31:0] rdata;
    bit slverr;
    int waits;
    apb_access(1, addr, data, strb, rdata, slverr, waits);
    if (slverr != expect_error) fail($sformatf("write %03x: PSLVERR %b", addr, slverr));
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data, input bit expect_error = 0);
    bit slverr;
    int waits;
    apb_access(0, addr, 32'h0, 4'h0, data, slverr, waits);
    if (slverr != expect_error) fail($sformatf("read %03x: PSLVERR %b", addr, slverr));
    if (slverr && data != 0) fail($sformatf("read %03x with PSLVERR returned %08x", addr, data));
  endtask

  task automatic expect_reg(logic [11:0] addr, logic [31:0] expected);
    logic [31:0] value;
    read_reg(addr, value);
    if (value !== expected)
      fail($sformatf("read %03x: %08x, expected %08x", addr, value, expected));
  endtask

  task automatic core_reset(int cycles);
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    foreach (model_traffic[port, counter]) model_traffic[port][counter] = 0;
    foreach (model_error[port, kind]) model_error[port][kind] = 0;
    rst_n = 1'b1;
  endtask

  // Accesses while the core is in reset end with PSLVERR and change nothing
  task automatic test_core_reset();
    logic [31:0] value;
    progress("accesses during core reset end with PSLVERR");
    rst_n = 1'b0;
    repeat (4) @(posedge pclk);
    write_reg(TrackerTimeout, 32'h1234, 4'hF, 1);
    read_reg(Id, value, 1);
    core_reset(2);
    progress("first access after the core reset ends");
    begin
      logic [31:0] rdata;
      bit slverr;
      int waits;
      apb_access(1, TrackerTimeout, 32'h0000_0055, 4'hF, rdata, slverr, waits);
      progress($sformatf("access at the release ended with PSLVERR %b", slverr));
      expect_reg(TrackerTimeout, slverr ? 32'h0000_FFFF : 32'h0000_0055);
      write_reg(TrackerTimeout, 32'h0000_FFFF);
    end
  endtask

  // Reset values and read-only registers
  task automatic test_reset_values();
    logic [31:0] expected_strap;
    progress("reset values, ID and STRAP");
    expected_strap = {7'd0, active_mask(), 14'd0, 2'(strap_lane_mode)};
    expect_reg(Id, 32'h505A_0100);
    expect_reg(Strap, expected_strap);
    expect_reg(ContainTrigger, 0);
    expect_reg(ContainRelease, 0);
    expect_reg(TrackerTimeout, 32'h0000_FFFF);
    expect_reg(IrqStatus, 0);
    expect_reg(IrqEnable, 0);
    for (int port = 0; port < NUM_PORTS; port++) begin
      expect_reg(ContainMask + 12'(4 * port), 0);
      expect_reg(ContainStatus + 12'(4 * port), 0);
      expect_reg(P2pMask + 12'(4 * port), 32'h1FF);
    end
    write_reg(Id, 32'hFFFF_FFFF);
    write_reg(Strap, 32'hFFFF_FFFF);
    expect_reg(Id, 32'h505A_0100);
    expect_reg(Strap, expected_strap);
  endtask

  // Read-write registers, byte strobes and reserved bits
  task automatic test_rw();
    progress("read-write registers with byte strobes");
    write_reg(TrackerTimeout, 32'hDEAD_BEEF);
    expect_reg(TrackerTimeout, 32'h0000_BEEF);
    if (mgmt_hotplug_tracker_timeout != 16'hBEEF) fail("tracker timeout output differs");
    write_reg(TrackerTimeout, 32'h0000_12FF, 4'b0010);
    expect_reg(TrackerTimeout, 32'h0000_12EF);
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [31:0] mask_value = 32'h7FFF_0000 | 32'(16'h1357 * (port + 1));
      write_reg(ContainMask + 12'(4 * port), mask_value);
      write_reg(P2pMask + 12'(4 * port), 32'hFFFF_FE00 | 32'(9'h0A5 + port));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [31:0] mask_value = port == 0 ? 0 : 32'(16'h1357 * (port + 1)) & 32'h7FFF;
      expect_reg(ContainMask + 12'(4 * port), mask_value);
      expect_reg(P2pMask + 12'(4 * port), 32'(9'h0A5 + port));
      if (32'(mgmt_hotplug_contain_mask[port]) != mask_value) begin
        fail($sformatf("contain mask output of port %0d differs", port));
      end
      if (mgmt_route_p2p_allow[port] != 9'h0A5 + 9'(port)) begin
        fail($sformatf("P2P output of port %0d differs", port));
      end
    end
    write_reg(P2pMask + 12'(4 * 3), 32'h0000_0000, 4'b0001);
    expect_reg(P2pMask + 12'(4 * 3), 32'h0000_0100 & 32'(9'h0A5 + 3));
    write_reg(IrqEnable, 32'hFFFF_FFFF);
    expect_reg(IrqEnable, 32'h01FE_01FE);
    write_reg(IrqEnable, 32'h0);
  endtask

  // Trigger and release pulse once per write and read zero
  task automatic test_pulses();
    progress("containment trigger and release pulses");
    trigger_seen   = '0;
    release_seen   = '0;
    trigger_pulses = 0;
    write_reg(ContainTrigger, 32'h0000_01FF);
    write_reg(ContainRelease, 32'h0000_0106, 4'b0010);
    repeat (4) @(posedge clk);
    if (trigger_seen != 9'h1FE) fail($sformatf("trigger pulsed %09b", trigger_seen));
    if (trigger_pulses != 1) fail($sformatf("trigger pulsed in %0d cycles", trigger_pulses));
    if (release_seen != 9'h100) fail($sformatf("release pulsed %09b", release_seen));
    expect_reg(ContainTrigger, 0);
  endtask

  // Interrupt status, enable and the interrupt line
  task automatic test_irq();
    progress("interrupt status, enable and mgmt_irq");
    @(posedge clk);
    hotplug_mgmt_contain_event <= 9'b0_0000_0100;
    hotplug_mgmt_tracker_timeout_event <= 9'b1_0000_0000;
    @(posedge clk);
    hotplug_mgmt_contain_event <= '0;
    hotplug_mgmt_tracker_timeout_event <= '0;
    repeat (4) @(posedge clk);
    expect_reg(IrqStatus, 32'h0100_0004);
    if (mgmt_irq) fail("interrupt raised while disabled");
    write_reg(IrqEnable, 32'h0000_0004);
    repeat (4) @(posedge clk);
    if (!mgmt_irq) fail("interrupt not raised with its enable set");
    write_reg(IrqStatus, 32'h0000_0004);
    repeat (4) @(posedge clk);
    if (mgmt_irq) fail("interrupt still raised after clearing");
    expect_reg(IrqStatus, 32'h0100_0000);
    write_reg(IrqStatus, 32'h0100_0000, 4'b0111);
    expect_reg(IrqStatus, 32'h0100_0000);
    write_reg(IrqStatus, 32'h0100_0000, 4'b1000);
    expect_reg(IrqStatus, 0);
    write_reg(IrqEnable, 0);
  endtask

  // Containment status follows the hot-plug unit
  task automatic test_status();
    progress("containment status fields");
    for (int port = 0; port < NUM_PORTS; port++) begin
      hotplug_mgmt_status[port] = '{
          triggered: port[0],
          cause: contain_cause_e'(port % 4),
          quiet: port[1]
      };
    end
    repeat (2) @(posedge clk);
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [31:0] expected = port == 0 ? 0 : {28'd0, 1'(port >> 1), 2'(port % 4), 1'(port)};
      expect_reg(ContainStatus + 12'(4 * port), expected);
    end
    hotplug_mgmt_status = '0;
  endtask

  // Unmapped addresses
  task automatic test_unmapped();
    logic [31:0] value;
    logic [11:0] holes[$] = '{
        12'h01C,
        12'h03C,
        12'h064,
        12'h0A4,
        12'h0E4,
        12'h100,
        12'h3FC,
        12'h45C,
        12'h47C,
        12'h880,
        12'hFFC
    };
    progress("unmapped addresses end with PSLVERR");
    foreach (holes[index]) begin
      read_reg(holes[index], value, 1);
      write_reg(holes[index], 32'hFFFF_FFFF, 4'hF, 1);
    end
    expect_reg(TrackerTimeout, 32'h0000_12EF);
  endtask

  // Counters against the model, with traffic stopped while reading
  task automatic check_counters(string when);
    logic [31:0] low;
    logic [31:0] high;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int counter = 0; counter < 4; counter++) begin
        logic [11:0] addr = CountBase + 12'(128 * port + 8 * counter);
        read_reg(addr, low);
        read_reg(addr + 12'd4, high);
        if ({high, low} != model_traffic[port][counter]) begin
          fail($sformatf(
               "%s: port %0d traffic counter %0d is %016x, model %016x",
               when,
               port,
               counter,
               {
                 high, low
               },
               model_traffic[port][counter]
               ));
        end
      end
      for (int kind = 0; kind < NUM_ERROR_KINDS; kind++) begin
        read_reg(CountBase + 12'(128 * port + 32 + 4 * kind), low);
        if (64'(low) != model_error[port][kind]) begin
          fail($sformatf(
               "%s: port %0d error counter %0d is %08x, model %08x",
               when,
               port,
               kind,
               low,
               model_error[port][kind]
               ));
        end
      end
    end
  endtask

  task automatic run_traffic(int cycles);
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
    repeat (4) @(posedge clk);
  endtask

  task automatic test_counters();
    logic [31:0] low;
    progress("traffic and error counters under random events");
    run_traffic(3000);
    check_counters("after traffic");
    progress("clearing counters");
    write_reg(CountBase + 12'(128 * 1 + 8), 32'h0, 4'h1);
    model_traffic[1][1] = 0;
    write_reg(CountBase + 12'(128 * 2 + 20), 32'h0, 4'h8);
    model_traffic[2][2] = 0;
    write_reg(CountBase + 12'(128 * 1 + 32 + 4 * 5), 32'hFFFF_FFFF);
    model_error[1][5] = 0;
    write_reg(CountBase + 12'(128 * 1 + 32 + 4 * 6), 32'hFFFF_FFFF, 4'h0);
    check_counters("after clears");
    progress("low word carry into the high word");
    force u_dut.u_regs.g_counters[1].u_counters.traffic_low_q[2] = 32'hFFFF_FFC0;
    @(posedge clk);
    release u_dut.u_regs.g_counters[1].u_counters.traffic_low_q[2];
    model_traffic[1][2] = 64'hFFFF_FFC0;
    run_traffic(200);
    check_counters("after a carry");
    progress("the snapshot survives other reads and follows the last low word read");
    begin
      logic [31:0] low;
      logic [31:0] high;
      logic [11:0] carried = CountBase + 12'(128 * 1 + 8 * 2);
      logic [11:0] other = CountBase + 12'(128 * 2 + 8 * 2);
      read_reg(carried, low);
      read_reg(Id, high);
      read_reg(TrackerTimeout, high);
      read_reg(carried + 12'd4, high);
      if (64'(high) != model_traffic[1][2] >> 32) begin
        fail($sformatf(
             "high word %08x after other reads, model %08x", high, model_traffic[1][2] >> 32));
      end
      read_reg(carried, low);
      read_reg(other, low);
      read_reg(carried + 12'd4, high);
      if (64'(high) != model_traffic[2][2] >> 32) begin
        fail($sformatf("high word %08x does not follow the last low read", high));
      end
    end
    progress("error counter saturation");
    force u_dut.u_regs.g_counters[1].u_counters.error_count_q[3] = 32'hFFFF_FFFE;
    @(posedge clk);
    release u_dut.u_regs.g_counters[1].u_counters.error_count_q[3];
    model_error[1][3] = 64'hFFFF_FFFE;
    run_traffic(400);
    read_reg(CountBase + 12'(128 + 32 + 12), low);
    if (low != 32'hFFFF_FFFF) fail($sformatf("error counter did not saturate: %08x", low));
    check_counters("after saturation");
  endtask

  // An APB reset alone abandons the access in flight and leaves the core untouched
  task automatic test_apb_reset();
    progress("APB reset in the middle of an access");
    @(posedge pclk);
    #1;
    apb_psel   = 1'b1;
    apb_pwrite = 1'b1;
    apb_paddr  = TrackerTimeout;
    apb_pwdata = 32'h0000_4321;
    apb_pstrb  = 4'hF;
    @(posedge pclk);
    #1;
    apb_penable = 1'b1;
    @(posedge pclk);
    #1;
    presetn = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    repeat (3) @(posedge pclk);
    if (apb_pready) fail("response during APB reset");
    presetn = 1'b1;
    progress("first access after the APB reset ends");
    expect_reg(P2pMask + 12'(4 * 4), 32'(9'h0A5 + 4));
    write_reg(TrackerTimeout, 32'h0000_0777);
    expect_reg(TrackerTimeout, 32'h0000_0777);
  endtask

  // Drive one access and end it early if presetn falls; return whether PREADY came
  task automatic apb_access_until_reset(bit write, logic [11:0] addr, logic [31:0] wdata,
                                        output logic [31:0] rdata, output bit slverr,
                                        output bit done);
    int waits = 0;
    done   = 0;
    rdata  = '0;
    slverr = 0;
    @(posedge pclk);
    #1;
    apb_psel = presetn;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = wdata;
    apb_pstrb = write ? 4'hF : 4'h0;
    @(posedge pclk);
    #1;
    apb_penable = presetn;
    while (presetn && apb_psel && waits < 200) begin
      @(posedge pclk);
      #1;
      waits++;
      if (apb_pready) begin
        done   = 1;
        rdata  = apb_prdata;
        slverr = apb_pslverr;
        break;
      end
    end
    @(posedge pclk);
    #1;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    if (waits >= 200) fail($sformatf("access to %03x never completed", addr));
  endtask

  // Sweep each reset alone over an access, in steps shorter than either clock period
  task automatic test_reset_sweep();
    localparam logic [11:0] Target = P2pMask + 12'(4 * 2);
    localparam logic [31:0] Before = 32'h0000_00A5;
    localparam logic [31:0] After = 32'h0000_01FF;
    time start;
    time span;
    logic [31:0] value;
    bit slverr;
    bit done;
    int waits;
    int performed = 0;
    int dropped = 0;
    int read_errors = 0;
    int read_values = 0;
    logic [31:0] neighbor_mask;
    logic [31:0] timeout;

    // Time one write from its setup phase to the end of its access
    write_reg(ContainMask + 12'(4 * 2), 32'h0000_0000);
    write_reg(Target, Before);
    read_reg(P2pMask + 12'(4 * 3), neighbor_mask);
    read_reg(TrackerTimeout, timeout);
    start = $time;
    apb_access(1, Target, After, 4'hF, value, slverr, waits);
    span = $time - start + 20;
    progress($sformatf("APB reset at every point of a %0t-long write to P2P_MASK[2]", span));

    for (time offset = 0; offset < span; offset += 3) begin
      int pulses = trigger_pulses;
      port_mask_t released = release_seen;
      write_reg(Target, Before);
      fork
        apb_access_until_reset(1, Target, After, value, slverr, done);
        begin
          #(offset);
          presetn = 1'b0;
          repeat (3) @(posedge pclk);
          #1;
          presetn = 1'b1;
        end
      join
      repeat (4) @(posedge pclk);

      // Check that the write is whole or absent and that no other register moved
      read_reg(Target, value);
      if (value == After) performed++;
      else if (value == Before && !done) dropped++;
      else fail($sformatf("APB reset %0t into a write: P2P_MASK[2] reads %08x", offset, value));
      expect_reg(ContainMask + 12'(4 * 2), 32'h0000_0000);
      expect_reg(P2pMask + 12'(4 * 3), neighbor_mask);
      expect_reg(TrackerTimeout, timeout);
      if (trigger_pulses != pulses || release_seen != released)
        fail($sformatf("APB reset %0t into a write pulsed a containment control", offset));
    end
    progress($sformatf("APB reset: %0d writes performed whole, %0d dropped", performed, dropped));

    // Sweep a core reset over a read of ID
    progress($sformatf("core reset at every point of a read of ID"));
    for (time offset = 0; offset < span; offset += 3) begin
      fork
        apb_access_until_reset(0, Id, 32'h0, value, slverr, done);
        begin
          #(offset);
          rst_n = 1'b0;
          repeat (2) @(posedge clk);
          #1;
          rst_n = 1'b1;
        end
      join
      if (slverr && value == '0) read_errors++;
      else if (!slverr && value == 32'h505A_0100) read_values++;
      else
        fail($sformatf(
             "core reset %0t into a read: PSLVERR %b with data %08x", offset, slverr, value));
      repeat (8) @(posedge pclk);
      expect_reg(Id, 32'h505A_0100);
    end
    foreach (model_traffic[port, counter]) model_traffic[port][counter] = 0;
    foreach (model_error[port, kind]) model_error[port][kind] = 0;
    progress(
        $sformatf(
        "core reset: %0d reads ended with PSLVERR, %0d completed first", read_errors, read_values));
    if (performed == 0 || dropped == 0 || read_errors == 0 || read_values == 0)
      fail("the sweep did not reach both outcomes of each reset");
  endtask

  initial begin
    int mode;
    if (!$value$plusargs("lane_mode=%d", mode)) mode = 0;
    if (!$value$plusargs("pclk_half=%d", pclk_half)) pclk_half = 7;
    wait_limit = 16 * (pclk_half > 5 ? pclk_half : 5) / pclk_half;
    strap_lane_mode = lane_mode_e'(mode);
    errors = 0;
    cycle = 0;
    traffic_on = 0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    hotplug_mgmt_status = '0;
    hotplug_mgmt_contain_event = '0;
    hotplug_mgmt_tracker_timeout_event = '0;
    #1;
    presetn = 1'b0;
    rst_n   = 1'b0;
    repeat (3) @(posedge pclk);
    presetn = 1'b1;
    test_core_reset();
    test_reset_values();
    test_rw();
    test_pulses();
    test_irq();
    test_status();
    test_unmapped();
    test_counters();
    test_apb_reset();
    test_reset_sweep();
    progress($sformatf("longest access took %0d pclk cycles in its access phase", max_waits));
    if (errors == 0) $display("PASS pza_mgmt_tb: register map, crossing, resets and counters");
    else $display("FAIL pza_mgmt_tb: %0d errors", errors);
    $finish;
  end

  initial begin
    #(10 * WatchdogCycles);
    $display("FAIL pza_mgmt_tb: watchdog after %0d cycles", WatchdogCycles);
    $finish;
  end

endmodule
