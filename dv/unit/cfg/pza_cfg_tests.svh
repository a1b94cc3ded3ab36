// Configuration unit test sequences

// Every offset the specification lists, plus unused ones that read zero
int offsets[$] = '{
    'h000,
    'h004,
    'h008,
    'h00C,
    'h010,
    'h014,
    'h018,
    'h01C,
    'h020,
    'h024,
    'h028,
    'h02C,
    'h030,
    'h034,
    'h038,
    'h03C,
    'h040,
    'h044,
    'h048,
    'h04C,
    'h050,
    'h054,
    'h058,
    'h05C,
    'h060,
    'h064,
    'h068,
    'h06C,
    'h070,
    'h074,
    'h078,
    'h07C,
    'h080,
    'h084,
    'h088,
    'h08C,
    'h090,
    'h094,
    'h0FC,
    'h100,
    'h104,
    'h108,
    'h10C,
    'h110,
    'h114,
    'h118,
    'h11C,
    'h120,
    'h124,
    'h128,
    'h12C,
    'h200,
    'hFFC
};

// Check the port controls against the model
task automatic check_controls(string what);
  for (int port = 0; port < NUM_PORTS; port++) begin
    bit [31:0] slot = model.stored(port, 'h060);
    bit upstream_reset = model.stored(0, 'h03C) [22];
    if (!model.active(port)) continue;
    check(cfg_hotplug_secondary_reset[port] == (port != 0 && (model.stored(port, 'h03C
          ) [22] || upstream_reset)), $sformatf("%s: secondary reset of port %0d", what, port));
    check(cfg_hotplug_link_disable[port] == (port != 0 && model.stored(port, 'h058) [4]), $sformatf(
          "%s: link disable of port %0d", what, port));
    check(cfg_link_d3hot[port] == model.d3hot(port), $sformatf("%s: D3hot of port %0d", what, port
          ));
    if (port != 0) begin
      check(cfg_slot_power_enable[port] == !slot[10], $sformatf(
            "%s: slot power of port %0d", what, port));
      check(cfg_slot_attention_led[port] == slot[7:6] && cfg_slot_power_led[port] == slot[9:8],
            $sformatf("%s: indicators of port %0d", what, port));
    end
  end
endtask

// Hold the downstream bridges in reset while the upstream bridge asks for it
function automatic void model_secondary_reset();
  if (model.stored(0, 'h03C) [22]) begin
    for (int port = 1; port < NUM_PORTS; port++) model.reset_bridge(port, 1);
  end
endfunction

// Read every listed offset of every existing bridge
task automatic read_all(string what);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (!model.active(port)) continue;
    foreach (offsets[index]) bridge_read(port, offsets[index]);
  end
  drain();
  $display("pza_cfg_tb: %s, every register of %0d bridges read", what,
           model.mode == LANE_MODE_X16 ? 3 : model.mode == LANE_MODE_X8 ? 5 : 9);
endtask

// Give the upstream bridge bus numbers and each downstream bridge a range
task automatic enumerate(bit [7:0] root_bus);
  bridge_write(0, 'h018, 32'h0);
  request(0, root_bus, 0, 0, 'h018, 1, {8'h00, 8'hF0, 8'(root_bus + 1), root_bus}, 4'hF,
          "upstream bus numbers");
  for (int port = 1; port < NUM_PORTS; port++) begin
    bit [7:0] secondary = 8'(root_bus + 2 + 16 * (port - 1));
    if (!model.active(port)) continue;
    bridge_write(port, 'h018, {8'h00, 8'(secondary + 15), secondary, 8'(root_bus + 1)});
  end
  drain();
  check_controls("enumerate");
endtask

// Unsupported requests and their logging at the upstream port
task automatic test_unsupported();
  bit [7:0] internal_bus = model.stored(0, 'h018) [15:8];
  request(0, model.captured_bus, 0, 1, 'h000, 0, 0, 4'hF, "Type 0 function 1");
  request(0, model.captured_bus, 0, 3, 'h018, 1, 32'hFFFF_FFFF, 4'hF, "Type 0 function 3");
  request(1, 8'(internal_bus + 1), 0, 0, 'h000, 0, 0, 4'hF, "Type 1 wrong bus");
  request(1, internal_bus, 5'd7, 0, 'h000, 0, 0, 4'hF, "Type 1 missing device");
  request(1, internal_bus, 5'd9, 0, 'h000, 0, 0, 4'hF, "Type 1 device 9");
  request(1, internal_bus, 5'd0, 2, 'h004, 1, 32'h7, 4'hF, "Type 1 function 2");
  request(0, 8'h00, 5'd3, 0, 'h000, 0, 0, 4'hF, "Type 0 device 3");
  foreach (offsets[index]) if (offsets[index] >= 'h100) bridge_read(0, offsets[index]);
  bridge_read(0, 'h050);
  drain();
  check(unsupported_count == unsupported_expect, $sformatf(
        "cfg_error Unsupported Request pulses %0d, expected %0d",
        unsupported_count,
        unsupported_expect
        ));
  $display("pza_cfg_tb: unsupported requests answered and logged");
endtask

// Random register traffic with back-to-back requests and backpressure
task automatic test_random(int count);
  backpressure = 1'b1;
  for (int step = 0; step < count; step++) begin
    int port;
    int offset = offsets[$urandom_range(offsets.size()-1)];
    bit [31:0] data = $urandom;
    bit [3:0] byte_enable = 4'($urandom);
    do port = $urandom_range(NUM_PORTS - 1); while (!model.active(port));
    if ($urandom_range(3) == 0) offset = 'h018 + 4 * $urandom_range(6);
    if (port == 0 && offset == 'h03C && $urandom_range(7) != 0) data[22] = 1'b0;
    if (port == 0 && offset == 'h018) data[15:8] = 8'h01;
    if ($urandom_range(1) == 0) begin
      bridge_write(port, offset, data, byte_enable);
      model_secondary_reset();
    end else begin
      bridge_read(port, offset, byte_enable);
    end
    if ($urandom_range(15) == 0) repeat ($urandom_range(5)) @(negedge clk);
  end
  drain();
  backpressure = 1'b0;
  check_controls("random");
  for (int port = 0; port < NUM_PORTS; port++) begin
    check(retrain_count[port] == retrain_expect[port], $sformatf(
          "retrain pulses of port %0d: %0d, expected %0d",
          port,
          retrain_count[port],
          retrain_expect[port]
          ));
  end
  $display("pza_cfg_tb: %0d random accesses", count);
endtask

// Upstream hot reset alone, in mid-request and with a request waiting at its end
task automatic test_upstream_reset();
  bridge_write(0, 'h018, 32'h0);
  bridge_write(0, 'h050, 32'h0000_000F);
  bridge_write(0, 'h108, 32'h0010_0000);
  drain();

  hotplug_cfg_upstream_reset = 1'b1;
  model.upstream_reset();
  repeat (3) begin
    @(negedge clk);
    check(!cfg_ingress_ready, "ready during upstream reset");
  end
  hotplug_cfg_upstream_reset = 1'b0;
  @(negedge clk);
  read_all("after upstream reset");

  // Reset while a write is in flight discards the write
  bridge_write(0, 'h088, 32'h1234_5678);
  model.upstream_reset();
  hotplug_cfg_upstream_reset = 1'b1;
  repeat (6) @(negedge clk);
  hotplug_cfg_upstream_reset = 1'b0;
  drain();

  // A request offered as the reset ends is served
  hotplug_cfg_upstream_reset = 1'b1;
  repeat (2) @(negedge clk);
  hotplug_cfg_upstream_reset = 1'b0;
  model.upstream_reset();
  bridge_read(0, 'h088);
  bridge_read(0, 'h108);
  drain();
  $display("pza_cfg_tb: upstream reset");
endtask

// Secondary Bus Reset of the upstream bridge resets the downstream bridges
task automatic test_secondary_reset();
  bridge_write(1, 'h030, 32'hABCD_1234);
  bridge_write(1, 'h03C, 32'h0040_0000);
  drain();
  check_controls("downstream secondary reset");
  bridge_write(1, 'h03C, 32'h0);
  bridge_write(0, 'h03C, 32'h0040_0000);
  model_secondary_reset();
  drain();
  check_controls("upstream secondary reset");
  bridge_write(1, 'h030, 32'h5555_AAAA);
  model_secondary_reset();
  bridge_read(1, 'h030);
  bridge_write(0, 'h03C, 32'h0);
  bridge_read(1, 'h030);
  drain();
  $display("pza_cfg_tb: secondary bus reset");
endtask

// Take the next switch TLP sent upstream
task automatic next_upstream(output local_tlp_t tlp, input string what);
  int wait_cycles = 0;
  while (upstream_queue.size() == 0 && wait_cycles < 200) begin
    @(negedge clk);
    wait_cycles++;
  end
  if (upstream_queue.size() == 0) begin
    check(0, $sformatf("%s: no TLP upstream", what));
    tlp = '0;
  end else begin
    tlp = upstream_queue.pop_front();
  end
endtask

task automatic expect_quiet(string what);
  repeat (30) @(negedge clk);
  check(upstream_queue.size() == 0, $sformatf("%s: %0d unexpected TLPs", what, upstream_queue.size()
        ));
  upstream_queue.delete();
endtask

// Pulse a slot event on one port
task automatic slot_event(int port, int kind);
  slot_event_t event_bits = '0;
  event_bits.presence = model.presence[port];
  case (kind)
    0: event_bits.attention_button_pressed = 1'b1;
    1: event_bits.power_fault_detected = 1'b1;
    2: event_bits.presence_changed = 1'b1;
    default: event_bits.dll_state_changed = 1'b1;
  endcase
  hotplug_cfg_slot_event[port] = event_bits;
  @(negedge clk);
  hotplug_cfg_slot_event[port] = '{presence: model.presence[port], default: 1'b0};
  model.set_bits(port, 'h060,
                 kind == 0 ? 32'h0001_0000 : kind == 1 ? 32'h0002_0000 :
                   kind == 2 ? 32'h0008_0000 : 32'h0100_0000);
  repeat (3) @(negedge clk);
endtask

// Hot-plug interrupts by MSI and INTx
task automatic test_hotplug_interrupts();
  local_tlp_t tlp;

  // Presence and its status
  model.presence[1] = 1'b1;
  hotplug_cfg_slot_event[1] = '{presence: 1'b1, default: 1'b0};
  slot_event(1, 2);
  bridge_read(1, 'h060);
  bridge_write(1, 'h060, 32'h0008_0000 | 32'h0000_03C0, 4'hC);
  bridge_read(1, 'h060);
  drain();

  // MSI with a 32-bit address
  bridge_write(1, 'h088, 32'hFEE0_1004);
  bridge_write(1, 'h08C, 32'h0);
  bridge_write(1, 'h090, 32'h0000_4A21);
  bridge_write(1, 'h084, 32'h0001_0000);
  bridge_write(1, 'h004, 32'h0000_0004);
  bridge_write(1, 'h060, 32'h0000_02E8);
  drain();
  expect_quiet("MSI before the event");
  slot_event(1, 2);
  next_upstream(tlp, "MSI");
  check(tlp.hdr[0] == 32'h4000_0001 && tlp.hdr[1] == {model.bridge_id(1
        ), 16'h000F} && tlp.hdr[2] == 32'hFEE0_1004 && tlp.data == swap(32'h0000_4A21), $sformatf(
        "MSI 32-bit: %h %h", tlp.hdr, tlp.data));
  slot_event(1, 2);
  expect_quiet("MSI while the status is set");
  bridge_write(1, 'h060, 32'h0008_0000, 4'h4);
  bridge_write(1, 'h08C, 32'h0000_0001);
  drain();
  slot_event(1, 3);
  expect_quiet("MSI for a disabled event");
  slot_event(1, 2);
  next_upstream(tlp, "MSI 64-bit");
  check(tlp.hdr[0] == 32'h6000_0001 && tlp.hdr[2] == 32'h0000_0001 && tlp.hdr[3] == 32'hFEE0_1004,
        $sformatf("MSI 64-bit: %h", tlp.hdr));
  bridge_read(1, 'h060);
  bridge_write(1, 'h060, 32'h0108_0000, 4'hC);
  drain();

  // INTx of port 2 maps to INTB
  bridge_write(2, 'h060, 32'h0000_0221);
  drain();
  slot_event(2, 0);
  model.intx_pending[2] = 1'b1;
  next_upstream(tlp, "Assert_INTB");
  check(tlp.hdr[0][31:24] == 8'h34 && tlp.hdr[1] == {model.bridge_id(0), 16'h0021}, $sformatf(
        "Assert_INTB: %h", tlp.hdr));
  bridge_read(2, 'h004);
  bridge_write(2, 'h060, 32'h0001_0000, 4'h4);
  model.intx_pending[2] = 1'b0;
  drain();
  next_upstream(tlp, "Deassert_INTB");
  check(tlp.hdr[1] == {model.bridge_id(0), 16'h0025}, $sformatf("Deassert_INTB: %h", tlp.hdr));

  // Interrupt Disable holds the wire low but keeps Interrupt Status
  bridge_write(2, 'h004, 32'h0000_0400);
  drain();
  slot_event(2, 0);
  model.intx_pending[2] = 1'b1;
  bridge_read(2, 'h004);
  drain();
  expect_quiet("INTx while disabled");
  bridge_write(2, 'h004, 32'h0000_0000);
  drain();
  next_upstream(tlp, "Assert_INTB after enable");
  check(tlp.hdr[1] == {model.bridge_id(0), 16'h0021}, $sformatf("Assert_INTB: %h", tlp.hdr));
  bridge_write(2, 'h060, 32'h0001_0000, 4'h4);
  model.intx_pending[2] = 1'b0;
  drain();
  next_upstream(tlp, "Deassert_INTB after clear");
  bridge_write(2, 'h060, 32'h0000_03C0);
  drain();
  expect_quiet("hot-plug end");
  $display("pza_cfg_tb: hot-plug MSI and INTx");
endtask

// Pulse an error event of a port
task automatic error_event(int port, error_event_t link_bits, error_event_t ingress_bits,
                           tlp_hdr_t hdr, bit hdr_valid);
  link_error[port] = link_bits;
  ingress_error[port] = ingress_bits;
  ingress_header_log[port] = '{valid: hdr_valid, hdr: hdr};
  @(negedge clk);
  link_error[port] = '0;
  ingress_error[port] = '0;
  ingress_header_log[port] = '0;
  repeat (4) @(negedge clk);
endtask

// Errors detected by the ports and received error messages
task automatic test_errors();
  tlp_hdr_t write_hdr;
  error_event_t bits;
  write_hdr[0] = 32'h4000_0010;
  write_hdr[1] = 32'h0100_00FF;
  write_hdr[2] = 32'h8000_0040;
  write_hdr[3] = 32'h0;

  // Bad TLP on port 1, reported once enabled
  bits = '0;
  bits.bad_tlp = 1'b1;
  error_event(1, bits, '0, '0, 0);
  model.error(1, 0, 32'h40, '0, 0, 0);
  check_messages("ERR_COR disabled by Device Control");
  bridge_write(1, 'h050, 32'h0000_0007);
  bridge_write(0, 'h03C, 32'h0002_0000);
  drain();
  error_event(1, bits, '0, '0, 0);
  model.error(1, 0, 32'h40, '0, 0, 0);
  check_messages("ERR_COR of port 1");

  // Poisoned write on port 1 is advisory, silent while the advisory bit is masked
  bits = '0;
  bits.poisoned = 1'b1;
  error_event(1, '0, bits, write_hdr, 1);
  model.error(1, 32'h1000, 0, write_hdr, 1, 0);
  check_messages("poisoned with advisory masked");
  bridge_write(1, 'h114, 32'h0);
  bridge_write(1, 'h050, 32'h0000_000F);
  drain();
  error_event(1, '0, bits, write_hdr, 1);
  model.error(1, 32'h1000, 0, write_hdr, 1, 0);
  check_messages("poisoned as ERR_COR");

  // Unsupported posted request on port 1 is non-fatal
  bits = '0;
  bits.unsupported = 1'b1;
  error_event(1, '0, bits, write_hdr, 1);
  model.error(1, 32'h0010_0000, 0, write_hdr, 1, 0);
  check_messages("ERR_NONFATAL of port 1");

  // Surprise down on port 1 is fatal and keeps the first error pointer
  bits = '0;
  bits.surprise_down = 1'b1;
  error_event(1, bits, '0, '0, 0);
  model.error(1, 32'h20, 0, '0, 0, 0);
  check_messages("ERR_FATAL of port 1");
  foreach (offsets[index]) if (offsets[index] >= 'h100) bridge_read(1, offsets[index]);
  bridge_read(1, 'h004);
  bridge_read(1, 'h01C);
  bridge_read(1, 'h050);
  bridge_read(0, 'h01C);
  drain();

  // Check that Signaled System Error follows Command SERR# Enable alone
  begin
    bit [31:0] command = model.stored(1, 'h004) & 32'h0000_FFFF;
    bit [31:0] device_control = model.stored(1, 'h050) & 32'h0000_FFFF;
    bridge_write(1, 'h004, (command & ~32'h0000_0100) | 32'h4000_0000);
    bridge_write(1, 'h050, 32'h0000_0004);
    drain();
    bits = '0;
    bits.dl_protocol = 1'b1;
    error_event(1, bits, '0, '0, 0);
    model.error(1, 32'h10, 0, '0, 0, 0);
    check_messages("ERR_FATAL of port 1 without SERR# Enable");
    bridge_read(1, 'h004);
    bridge_write(1, 'h004, command | 32'h0000_0100);
    drain();
    error_event(1, bits, '0, '0, 0);
    model.error(1, 32'h10, 0, '0, 0, 0);
    check_messages("ERR_FATAL of port 1 with SERR# Enable");
    bridge_read(1, 'h004);
    bridge_write(1, 'h004, command | 32'h4000_0000);
    bridge_write(1, 'h050, device_control);
    bridge_write(1, 'h104, 32'h0000_0010);
    drain();
  end

  // Clearing the pointed error lets the next one log
  bridge_write(1, 'h104, 32'h0000_1000);
  bridge_write(1, 'h108, 32'h0000_0020);
  drain();
  bits = '0;
  bits.malformed = 1'b1;
  bits.surprise_down = 1'b1;
  write_hdr[2] = 32'h8000_0080;
  error_event(1, '0, bits, write_hdr, 1);
  model.error(1, 32'h0004_0020, 0, write_hdr, 1, 0);
  check_messages("ERR_FATAL of malformed");
  foreach (offsets[index]) if (offsets[index] >= 'h100) bridge_read(1, offsets[index]);
  drain();

  // Upstream port error signaled by SERR# Enable alone
  bits = '0;
  bits.dl_protocol = 1'b1;
  error_event(0, bits, '0, '0, 0);
  model.error(0, 32'h10, 0, '0, 0, 0);
  check_messages("upstream error not enabled");
  bridge_write(0, 'h004, 32'h0000_0100);
  drain();
  error_event(0, bits, '0, '0, 0);
  model.error(0, 32'h10, 0, '0, 0, 0);
  check_messages("ERR_FATAL of the upstream port");

  // Unsupported non-posted request is an advisory non-fatal error
  bridge_write(0, 'h114, 32'h0);
  bridge_write(0, 'h050, 32'h0000_000F);
  drain();
  bits = '0;
  bits.unsupported = 1'b1;
  write_hdr[0] = 32'h0000_0001;
  error_event(0, '0, bits, write_hdr, 1);
  model.error(0, 32'h0010_0000, 0, write_hdr, 1, 1);
  check_messages("advisory non-fatal");
  bridge_write(0, 'h10C, 32'h0010_0000);
  drain();
  error_event(0, '0, bits, write_hdr, 1);
  model.error(0, 32'h0010_0000, 0, write_hdr, 1, 1);
  check_messages("fatal unsupported request");
  foreach (offsets[index]) if (offsets[index] >= 'h100) bridge_read(0, offsets[index]);
  bridge_read(0, 'h004);
  bridge_read(0, 'h050);
  drain();

  // Completer abort answered by the tracker of port 2
  bits = '0;
  bits.completer_abort = 1'b1;
  hotplug_error[2] = bits;
  @(negedge clk);
  hotplug_error[2] = '0;
  repeat (4) @(negedge clk);
  model.error(2, 32'h8000, 0, '0, 0, 0);
  check_messages("completer abort");
  bridge_read(2, 'h004);
  bridge_read(2, 'h104);
  bridge_read(2, 'h118);
  drain();

  // Forwarding through the upstream bridge needs its SERR# Enable
  bridge_write(0, 'h03C, 32'h0);
  drain();
  bits = '0;
  bits.replay_timeout = 1'b1;
  error_event(1, bits, '0, '0, 0);
  model.error(1, 0, 32'h1000, '0, 0, 0);
  check_messages("blocked by upstream SERR# Enable");

  // Received error messages set Received System Error
  ingress_cfg_err_message[2] = 3'b010;
  @(negedge clk);
  ingress_cfg_err_message[2] = 3'b000;
  model.set_bits(2, 'h01C, 32'h4000_0000);
  bridge_write(2, 'h03C, 32'h0002_0000);
  drain();
  ingress_cfg_err_message[2] = 3'b001;
  @(negedge clk);
  ingress_cfg_err_message[2] = 3'b100;
  @(negedge clk);
  ingress_cfg_err_message[2] = 3'b000;
  model.set_bits(0, 'h01C, 32'h4000_0000);
  bridge_read(2, 'h01C);
  bridge_read(0, 'h01C);
  drain();
  check_messages("received messages");
  $display("pza_cfg_tb: error logging and signaling");
endtask

// Send a message into the switch from an ingress
task automatic message_in(int port, bit [7:0] code, bit [31:0] data);
  tlp_hdr_t hdr = '0;
  hdr[0] = {3'b001, 5'b10100, 24'h0};
  hdr[1] = {16'h0100, 8'h00, code};
  ingress_msg_valid[port] = 1'b1;
  ingress_msg_hdr[port] = hdr;
  ingress_msg_data[port] = data;
  @(negedge clk);
  check(msg_ingress_ready[port], "message ready");
  ingress_msg_valid[port] = 1'b0;
  repeat (2) @(negedge clk);
endtask

// PME_TO_Ack gathering and slot power messages
task automatic test_messages();
  local_tlp_t tlp;

  // No downstream port up: answer at once
  hotplug_port_down = 9'h006;
  @(negedge clk);
  message_in(0, 8'h19, 0);
  expect_message(0, 8'h1B);
  check_messages("PME_TO_Ack with no port up");

  // Two ports up: one acks, the other goes down
  hotplug_port_down = '0;
  @(negedge clk);
  message_in(0, 8'h19, 0);
  egress_cfg_pme_turn_off_sent = 9'h006;
  @(negedge clk);
  egress_cfg_pme_turn_off_sent = '0;
  message_in(1, 8'h1B, 0);
  expect_quiet("PME_TO_Ack while port 2 owes one");
  hotplug_port_down = 9'h004;
  @(negedge clk);
  hotplug_port_down = '0;
  expect_message(0, 8'h1B);
  check_messages("PME_TO_Ack after port 2 went down");

  // Both ack
  message_in(0, 8'h19, 0);
  egress_cfg_pme_turn_off_sent = 9'h006;
  @(negedge clk);
  egress_cfg_pme_turn_off_sent = '0;
  message_in(2, 8'h1B, 0);
  expect_quiet("PME_TO_Ack while port 1 owes one");
  message_in(1, 8'h1B, 0);
  expect_message(0, 8'h1B);
  check_messages("PME_TO_Ack after both acks");

  // Set_Slot_Power_Limit from the root is captured
  message_in(0, 8'h50, {8'h19, 6'h0, 2'd2, 16'h0});
  model.power_limit_value = 8'h19;
  model.power_limit_scale = 2'd2;
  bridge_read(0, 'h04C);
  drain();

  // A downstream link coming up gets Set_Slot_Power_Limit
  link_dl_state[2] = DL_ACTIVE;
  repeat (4) @(negedge clk);
  check(downstream_queue[2].size() == 1, "Set_Slot_Power_Limit on link up");
  if (downstream_queue[2].size() != 0) begin
    tlp = downstream_queue[2].pop_front();
    check(tlp.hdr[0] == 32'h7400_0001 && tlp.hdr[1] == {model.bridge_id(2
          ), 16'h0050} && tlp.data == {8'd75, 24'h0}, $sformatf(
          "Set_Slot_Power_Limit: %h %h", tlp.hdr, tlp.data));
  end
  $display("pza_cfg_tb: messages");
endtask

// Link status follows the link layer and PHY
task automatic test_link_status();
  for (int port = 0; port < NUM_PORTS; port++) begin
    link_width_t width = link_width_t'(1 << $urandom_range(4));
    link_rate_t  rate = link_rate_t'($urandom_range(5, 1));
    phy_link_width[port] = width;
    phy_link_rate[port] = rate;
    link_dl_state[port] = DL_ACTIVE;
    model.link_width[port] = width;
    model.link_rate[port] = rate;
    model.link_active[port] = 1'b1;
  end
  @(negedge clk);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (model.active(port)) bridge_read(port, 'h058);
  end
  drain();
  for (int port = 0; port < NUM_PORTS; port++) downstream_queue[port].delete();
  $display("pza_cfg_tb: link status");
endtask

// Shared INTx wires in x4 mode
int shared_ports[2] = '{1, 5};

task automatic test_shared_intx();
  local_tlp_t tlp;
  foreach (shared_ports[index]) begin
    bridge_write(shared_ports[index], 'h004, 32'h0);
    bridge_write(shared_ports[index], 'h084, 32'h0);
    bridge_write(shared_ports[index], 'h060, 32'h0000_0221);
  end
  drain();
  slot_event(1, 0);
  next_upstream(tlp, "Assert_INTA of port 1");
  check(tlp.hdr[1] == {model.bridge_id(0), 16'h0020}, $sformatf("Assert_INTA: %h", tlp.hdr));
  slot_event(5, 0);
  expect_quiet("second source on INTA");
  bridge_write(1, 'h060, 32'h0001_0000, 4'h4);
  drain();
  expect_quiet("one source of INTA left");
  bridge_write(5, 'h060, 32'h0001_0000, 4'h4);
  drain();
  next_upstream(tlp, "Deassert_INTA");
  check(tlp.hdr[1] == {model.bridge_id(0), 16'h0024}, $sformatf("Deassert_INTA: %h", tlp.hdr));
  $display("pza_cfg_tb: shared INTx wire");
endtask

// Core reset in the middle of a request, with traffic before and after
task automatic test_core_reset();
  pause = 1'b0;
  fork
    begin
      for (int step = 0; step < 200; step++) begin
        int port;
        int offset = offsets[$urandom_range(offsets.size()-1)];
        wait (!pause);
        do port = $urandom_range(NUM_PORTS - 1); while (!model.active(port));
        if (offset == 'h058 || offset == 'h03C) offset = 'h028;
        if ($urandom_range(1) == 0) begin
          bridge_write(port, offset, $urandom, 4'($urandom));
          model_secondary_reset();
        end else begin
          bridge_read(port, offset, 4'($urandom));
        end
      end
    end
    begin
      repeat (300) @(negedge clk);
      pause = 1'b1;
      wait (!in_request);
      rst_n = 1'b0;
      model.power_on(model.mode);
      expect_queue.delete();
      upstream_queue.delete();
      @(negedge clk);
      check(!cfg_ingress_ready && msg_ingress_ready == '0 && cfg_egress_valid == '0,
            "ports quiet in core reset");
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      pause = 1'b0;
    end
  join
  drain();
  read_all("after core reset in traffic");
endtask

// Poisoned requests sent on the links set Master Data Parity Error
task automatic poisoned_requests_sent(port_mask_t ports);
  egress_cfg_poisoned_request = ports;
  @(negedge clk);
  egress_cfg_poisoned_request = '0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (ports[port] && model.active(port)) model.poisoned_request_sent(port);
  end
  repeat (4) @(negedge clk);
endtask

task automatic read_parity_status(string what);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (model.active(port)) begin
      bridge_read(port, 'h004);
      bridge_read(port, 'h01C);
    end
  end
  drain();
  $display("pza_cfg_tb: %s", what);
endtask

task automatic test_poisoned_requests();
  port_mask_t active_mask = '0;
  for (int port = 0; port < NUM_PORTS; port++) active_mask[port] = model.active(port);

  // Nothing is set while both enables are clear
  poisoned_requests_sent(active_mask);
  read_parity_status("poisoned requests sent with Parity Error Response clear");

  // Enable the upstream bridge's Command and bridge 1's Bridge Control only
  bridge_write(0, 'h004, model.stored(0, 'h004) | 32'h0000_0040, 4'b0001);
  bridge_write(1, 'h03C, model.stored(1, 'h03C) | 32'h0001_0000, 4'b0100);
  drain();
  poisoned_requests_sent(active_mask);
  read_parity_status("poisoned requests sent with Parity Error Response set on bridges 0 and 1");

  // One port at a time, then clear the bits
  bridge_write(2, 'h03C, model.stored(2, 'h03C) | 32'h0001_0000, 4'b0100);
  drain();
  poisoned_requests_sent(9'h004);
  read_parity_status("poisoned request sent on port 2");
  bridge_write(0, 'h004, 32'h0100_0000, 4'b1000);
  bridge_write(1, 'h01C, 32'h0100_0000, 4'b1000);
  bridge_write(2, 'h01C, 32'h0100_0000, 4'b1000);
  drain();
  read_parity_status("Master Data Parity Error cleared");
endtask

task automatic run_tests();
  $display("pza_cfg_tb: x16 mode");
  power_on(LANE_MODE_X16);
  read_all("reset values");
  enumerate(8'h00);
  read_all("after enumeration");
  test_unsupported();
  test_random(600);
  test_upstream_reset();
  enumerate(8'h00);
  test_secondary_reset();
  test_hotplug_interrupts();
  test_errors();
  test_poisoned_requests();
  test_messages();
  test_link_status();

  $display("pza_cfg_tb: x4 mode");
  power_on(LANE_MODE_X4);
  read_all("reset values");
  enumerate(8'h20);
  read_all("after enumeration");
  test_random(600);
  test_shared_intx();

  $display("pza_cfg_tb: x8 mode");
  power_on(LANE_MODE_X8);
  enumerate(8'h05);
  test_unsupported();
  test_random(300);
  test_core_reset();
endtask
