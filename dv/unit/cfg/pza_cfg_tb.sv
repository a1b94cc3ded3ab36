// Configuration unit test

module pza_cfg_tb;

  import pza_pkg::*;

  `include "pza_cfg_model.svh"

  localparam logic [15:0] TestVendorId = 16'h1234;
  localparam logic [15:0] TestDeviceId = 16'h5678;
  localparam logic [7:0] TestRevisionId = 8'h9A;
  localparam int WatchdogCycles = 400000;
  localparam logic [15:0] RootId = 16'h0000;

  // Expected completion of one request
  typedef struct {
    tlp_hdr_t hdr;
    bit [31:0] data;
    bit with_data;
    string what;
  } expect_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  lane_mode_e strap_lane_mode = LANE_MODE_X16;
  logic strap_valid;
  port_mask_t strap_active;
  logic ingress_cfg_valid;
  tlp_hdr_t ingress_cfg_hdr;
  logic [DW_BITS-1:0] ingress_cfg_data;
  logic cfg_ingress_ready;
  logic cfg_ingress_done;
  port_mask_t ingress_msg_valid;
  tlp_hdr_t [NUM_PORTS-1:0] ingress_msg_hdr;
  logic [NUM_PORTS-1:0][DW_BITS-1:0] ingress_msg_data;
  port_mask_t msg_ingress_ready;
  logic [NUM_PORTS-1:0][2:0] ingress_cfg_err_message;
  port_mask_t cfg_egress_valid;
  local_tlp_t [NUM_PORTS-1:0] cfg_egress_tlp;
  port_mask_t egress_cfg_ready;
  logic [NUM_PORTS-1:0][15:0] cfg_egress_completer_id;
  port_mask_t egress_cfg_pme_turn_off_sent;
  port_mask_t egress_cfg_poisoned_request;
  route_table_t cfg_route_table;
  error_event_t [NUM_PORTS-1:0] link_error;
  error_event_t [NUM_PORTS-1:0] ingress_error;
  header_log_t [NUM_PORTS-1:0] ingress_header_log;
  dl_state_e [NUM_PORTS-1:0] link_dl_state;
  link_width_t [NUM_PORTS-1:0] phy_link_width;
  link_rate_t [NUM_PORTS-1:0] phy_link_rate;
  port_mask_t link_l1_active;
  port_mask_t hotplug_port_down;
  logic hotplug_cfg_upstream_reset;
  slot_event_t [NUM_PORTS-1:0] hotplug_cfg_slot_event;
  error_event_t [NUM_PORTS-1:0] hotplug_error;
  port_mask_t cfg_hotplug_secondary_reset;
  port_mask_t cfg_hotplug_link_disable;
  port_mask_t cfg_link_d3hot;
  port_mask_t cfg_phy_retrain_req;
  port_mask_t cfg_slot_power_enable;
  logic [NUM_PORTS-1:0][1:0] cfg_slot_attention_led;
  logic [NUM_PORTS-1:0][1:0] cfg_slot_power_led;
  error_event_t [NUM_PORTS-1:0] cfg_error;
  int unsupported_count;
  int unsupported_expect;

  pza_cfg_model model;
  expect_t expect_queue[$];
  local_tlp_t upstream_queue[$];
  local_tlp_t downstream_queue[NUM_PORTS][$];
  int errors;
  int checks;
  int done_count;
  int completion_count;
  int retrain_count[NUM_PORTS];
  bit [9:0] next_tag;
  bit backpressure;
  bit in_request;
  bit pause;

  always #5 clk = ~clk;

  pza_cfg #(
      .VENDOR_ID  (TestVendorId),
      .DEVICE_ID  (TestDeviceId),
      .REVISION_ID(TestRevisionId)
  ) u_cfg (
      .clk                         (clk),
      .rst_n                       (rst_n),
      .strap_lane_mode             (strap_lane_mode),
      .strap_active                (strap_active),
      .ingress_cfg_valid           (ingress_cfg_valid),
      .ingress_cfg_hdr             (ingress_cfg_hdr),
      .ingress_cfg_data            (ingress_cfg_data),
      .cfg_ingress_ready           (cfg_ingress_ready),
      .cfg_ingress_done            (cfg_ingress_done),
      .ingress_msg_valid           (ingress_msg_valid),
      .ingress_msg_hdr             (ingress_msg_hdr),
      .ingress_msg_data            (ingress_msg_data),
      .msg_ingress_ready           (msg_ingress_ready),
      .ingress_cfg_err_message     (ingress_cfg_err_message),
      .cfg_egress_valid            (cfg_egress_valid),
      .cfg_egress_tlp              (cfg_egress_tlp),
      .egress_cfg_ready            (egress_cfg_ready),
      .cfg_egress_completer_id     (cfg_egress_completer_id),
      .egress_cfg_pme_turn_off_sent(egress_cfg_pme_turn_off_sent),
      .egress_cfg_poisoned_request (egress_cfg_poisoned_request),
      .cfg_route_table             (cfg_route_table),
      .link_error                  (link_error),
      .ingress_error               (ingress_error),
      .ingress_header_log          (ingress_header_log),
      .link_dl_state               (link_dl_state),
      .phy_link_width              (phy_link_width),
      .phy_link_rate               (phy_link_rate),
      .link_l1_active              (link_l1_active),
      .hotplug_port_down           (hotplug_port_down),
      .hotplug_cfg_upstream_reset  (hotplug_cfg_upstream_reset),
      .hotplug_cfg_slot_event      (hotplug_cfg_slot_event),
      .hotplug_error               (hotplug_error),
      .cfg_hotplug_secondary_reset (cfg_hotplug_secondary_reset),
      .cfg_hotplug_link_disable    (cfg_hotplug_link_disable),
      .cfg_link_d3hot              (cfg_link_d3hot),
      .cfg_phy_retrain_req         (cfg_phy_retrain_req),
      .cfg_slot_power_enable       (cfg_slot_power_enable),
      .cfg_slot_attention_led      (cfg_slot_attention_led),
      .cfg_slot_power_led          (cfg_slot_power_led),
      .cfg_error                   (cfg_error)
  );

  // Report a mismatch
  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic bit [31:0] swap(bit [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Collect switch TLPs and completions
  // The ready for the coming edge is chosen first, so the handshake seen here
  // is the one the design completes at that edge.
  always @(negedge clk) begin
    egress_cfg_ready = backpressure ? NUM_PORTS'($urandom) : '1;
    if (rst_n) begin
      if (cfg_egress_valid[0] && egress_cfg_ready[0]) begin
        if (cfg_egress_tlp[0].hdr[0][28:24] == TYPE_CPL) begin
          check_completion(cfg_egress_tlp[0]);
        end else begin
          upstream_queue.push_back(cfg_egress_tlp[0]);
        end
      end
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (cfg_egress_valid[port] && egress_cfg_ready[port]) begin
          downstream_queue[port].push_back(cfg_egress_tlp[port]);
        end
      end
      if (cfg_ingress_done) begin
        done_count++;
        check_route_table();
      end
      if (cfg_error[0].unsupported) unsupported_count++;
      for (int port = 0; port < NUM_PORTS; port++) begin
        error_event_t allowed = '0;
        allowed.unsupported = port == 0;
        check((cfg_error[port] & ~allowed) == '0, $sformatf("cfg_error of port %0d", port));
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (cfg_phy_retrain_req[port]) retrain_count[port]++;
      end
    end
  end

  function automatic void check_completion(local_tlp_t tlp);
    expect_t expected;
    completion_count++;
    if (expect_queue.size() == 0) begin
      check(0, "completion with no request outstanding");
      return;
    end
    expected = expect_queue.pop_front();
    check(tlp.hdr[2:0] == expected.hdr[2:0], $sformatf(
          "%s: completion header %h, expected %h", expected.what, tlp.hdr[2:0], expected.hdr[2:0]));
    if (expected.with_data) begin
      check(tlp.data == expected.data, $sformatf(
            "%s: read data %h, expected %h", expected.what, swap(tlp.data), swap(expected.data)));
    end
  endfunction

  // Compare every existing bridge's routing fields at each commit
  function automatic void check_route_table();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (model.active(port)) begin
        check(cfg_route_table[port] == model.route(port), $sformatf(
              "route table of bridge %0d: %h, expected %h",
              port,
              cfg_route_table[port],
              model.route(
                  port
              )
              ));
      end
      check(cfg_egress_completer_id[port] == model.bridge_id(port) || !model.active(port),
            $sformatf(
            "completer ID of bridge %0d: %h, expected %h",
            port,
            cfg_egress_completer_id[port],
            model.bridge_id(
                port
            )
            ));
    end
  endfunction

  // Build a configuration request header
  function automatic tlp_hdr_t cfg_hdr(bit type1, bit [7:0] bus, bit [4:0] device,
                                       bit [2:0] function_number, int offset, bit write,
                                       bit [3:0] byte_enable, bit [9:0] tag);
    tlp_hdr_t hdr = '0;
    hdr[0][31:29] = write ? 3'b010 : 3'b000;
    hdr[0][28:24] = type1 ? 5'b00101 : 5'b00100;
    hdr[0][23] = tag[9];
    hdr[0][19] = tag[8];
    hdr[0][9:0] = 10'd1;
    hdr[1] = {RootId, tag[7:0], 4'h0, byte_enable};
    hdr[2] = {bus, device, function_number, 4'h0, 4'(offset >> 8), 6'(offset >> 2), 2'b00};
    return hdr;
  endfunction

  // Expect a message from a bridge
  function automatic void expect_message(int port, bit [7:0] code);
    model.message_expect.push_back('{requester: model.bridge_id(port), code: code});
  endfunction

  // Issue one request and queue its expected completion
  task automatic request(bit type1, bit [7:0] bus, bit [4:0] device, bit [2:0] function_number,
                         int offset, bit write, bit [31:0] data, bit [3:0] byte_enable,
                         string what);
    tlp_hdr_t hdr;
    expect_t expected;
    int target;
    bit [9:0] tag = next_tag;
    in_request = 1'b1;
    next_tag = next_tag + 10'd97;
    hdr = cfg_hdr(type1, bus, device, function_number, offset, write, byte_enable, tag);

    ingress_cfg_valid = 1'b1;
    ingress_cfg_hdr = hdr;
    ingress_cfg_data = swap(data);
    while (!cfg_ingress_ready) @(negedge clk);
    target = model.target(type1, bus, device, function_number);
    if (!type1 && write) model.captured_bus = bus;
    @(negedge clk);
    ingress_cfg_valid = 1'b0;
    ingress_cfg_hdr = tlp_hdr_t'($urandom);

    expected.what = $sformatf(
        "%s (%s %0d:%0d.%0d offset %h)",
        what,
        write ? "write" : "read",
        bus,
        device,
        function_number,
        offset
    );
    expected.hdr = '0;
    expected.hdr[0][31:29] = (target >= 0 && !write) ? 3'b010 : 3'b000;
    expected.hdr[0][28:24] = 5'b01010;
    expected.hdr[0][23] = tag[9];
    expected.hdr[0][19] = tag[8];
    expected.hdr[0][9:0] = (target >= 0 && !write) ? 10'd1 : 10'd0;
    expected.hdr[1] = {
      target >= 0 ? model.bridge_id(target) : model.bridge_id(0),
      target >= 0 ? 3'b000 : 3'b001,
      1'b0,
      12'd4
    };
    expected.hdr[2] = {RootId, tag[7:0], 8'h00};
    expected.with_data = target >= 0 && !write;
    expected.data = 0;
    if (target >= 0 && !write) begin
      expected.data = swap(model.read(target, offset) & model.byte_mask(byte_enable));
    end
    if (target >= 0 && write) begin
      if (target != 0 && offset == 'h058 && byte_enable[0] && data[5]) retrain_expect[target]++;
      model.write(target, offset, data, byte_enable);
    end
    if (target < 0) begin
      model.error(0, 32'h0010_0000, 0, hdr, 1, 1);
      unsupported_expect++;
    end
    expect_queue.push_back(expected);
    in_request = 1'b0;
  endtask

  int retrain_expect[NUM_PORTS];

  // Wait until every completion has arrived
  task automatic drain();
    int wait_cycles = 0;
    while (expect_queue.size() != 0 && wait_cycles < 2000) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(expect_queue.size() == 0, $sformatf("%0d completions missing", expect_queue.size()));
    repeat (4) @(negedge clk);
  endtask

  // Register access through the bridge of a port
  task automatic bridge_write(int port, int offset, bit [31:0] data, bit [3:0] byte_enable = 4'hF);
    if (port == 0) begin
      request(0, model.captured_bus, 0, 0, offset, 1, data, byte_enable, "upstream write");
    end else begin
      request(1, model.stored(0, 'h018) [15:8], 5'(port - 1), 0, offset, 1, data, byte_enable,
              "downstream write");
    end
  endtask

  task automatic bridge_read(int port, int offset, bit [3:0] byte_enable = 4'hF);
    if (port == 0) begin
      request(0, model.captured_bus, 0, 0, offset, 0, 0, byte_enable, "upstream read");
    end else begin
      request(1, model.stored(0, 'h018) [15:8], 5'(port - 1), 0, offset, 0, 0, byte_enable,
              "downstream read");
    end
  endtask

  // Check the switch messages sent upstream so far
  task automatic check_messages(string what);
    repeat (20) @(negedge clk);
    while (model.message_expect.size() != 0 || upstream_queue.size() != 0) begin
      if (model.message_expect.size() == 0) begin
        check(0, $sformatf("%s: unexpected TLP %h", what, upstream_queue[0].hdr));
        void'(upstream_queue.pop_front());
      end else if (upstream_queue.size() == 0) begin
        check(0, $sformatf(
              "%s: message %h from %h missing",
              what,
              model.message_expect[0].code,
              model.message_expect[0].requester
              ));
        void'(model.message_expect.pop_front());
      end else begin
        tlp_hdr_t hdr = upstream_queue.pop_front().hdr;
        pza_cfg_model::message_t expected = model.message_expect.pop_front();
        check(hdr[0][31:24] == 8'h30 || hdr[0][31:24] == 8'h34 || hdr[0][31:24] == 8'h35, $sformatf(
              "%s: message type %h", what, hdr[0][31:24]));
        check(hdr[1][31:16] == expected.requester && hdr[1][7:0] == expected.code, $sformatf(
              "%s: message %h from %h, expected %h from %h",
              what,
              hdr[1][7:0],
              hdr[1][31:16],
              expected.code,
              expected.requester
              ));
      end
    end
  endtask

  task automatic check_slot_outputs_low(string what);
    if (cfg_slot_power_enable != '0 || cfg_slot_attention_led != '0 || cfg_slot_power_led != '0) begin
      check(0, $sformatf(
            "%s: slot outputs %b, %b, %b are not low",
            what,
            cfg_slot_power_enable,
            cfg_slot_attention_led,
            cfg_slot_power_led
            ));
    end
  endtask

  // Sample the strap one cycle after reset and take the active ports a cycle
  // later, as the top level does
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strap_valid <= 1'b0;
    end else begin
      strap_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      strap_active <= '0;
    end else if (strap_valid) begin
      strap_active <= active_ports(strap_lane_mode);
    end
  end

  // Power on in a lane mode
  task automatic power_on(lane_mode_e mode);
    rst_n = 1'b0;
    strap_lane_mode = mode;
    model.power_on(mode);
    link_dl_state = '{default: DL_INACTIVE};
    phy_link_width = '0;
    phy_link_rate = '0;
    hotplug_cfg_slot_event = '0;
    hotplug_port_down = '0;
    repeat (3) @(negedge clk);
    check_slot_outputs_low("in reset");
    rst_n = 1'b1;
    @(negedge clk);
    check_slot_outputs_low("before the strap is sampled");
    @(negedge clk);
    check_controls("after power-on");
  endtask

  `include "pza_cfg_tests.svh"

  // Run every test
  initial begin
    model = new(TestVendorId, TestDeviceId, TestRevisionId);
    ingress_cfg_valid = 1'b0;
    ingress_cfg_hdr = '0;
    ingress_cfg_data = '0;
    ingress_msg_valid = '0;
    ingress_msg_hdr = '0;
    ingress_msg_data = '0;
    ingress_cfg_err_message = '0;
    egress_cfg_pme_turn_off_sent = '0;
    egress_cfg_poisoned_request = '0;
    link_error = '0;
    ingress_error = '0;
    ingress_header_log = '0;
    link_dl_state = '{default: DL_INACTIVE};
    phy_link_width = '0;
    phy_link_rate = '0;
    link_l1_active = '0;
    hotplug_port_down = '0;
    hotplug_cfg_upstream_reset = 1'b0;
    hotplug_cfg_slot_event = '0;
    hotplug_error = '0;
    backpressure = 1'b0;
    next_tag = 10'h3F5;

    fork
      begin
        run_tests();
      end
      begin
        repeat (WatchdogCycles) @(negedge clk);
        $display("FAIL pza_cfg_tb: watchdog after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    join_any

    if (errors == 0 && checks > 0) begin
      $display("PASS pza_cfg_tb: %0d checks, %0d completions, %0d commits", checks,
               completion_count, done_count);
    end else begin
      $display("FAIL pza_cfg_tb: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $finish;
  end

endmodule
