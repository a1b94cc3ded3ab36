// Hot-plug port netlist reset test

`timescale 1ns / 10ps

module pza_hotplug_port_gate_tb;
  import pza_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #0.938 clk = ~clk;

  // Idle inputs of an active port with a trained link and a card present
  logic active = 1'b1;
  dl_state_e dl_state = DL_ACTIVE;
  logic link_disable = 1'b0;
  logic secondary_reset = 1'b0;
  logic power_enable = 1'b1;
  logic upstream_reset = 1'b0;
  error_event_t error_event = '0;
  error_event_t contain_mask = '0;
  logic contain_trigger = 1'b0;
  logic contain_release = 1'b0;
  logic slot_presence = 1'b1;
  logic slot_attention_button = 1'b0;
  logic slot_power_fault = 1'b0;
  logic queues_empty = 1'b1;
  logic egress_stopped = 1'b0;
  logic tracker_lookup_idle = 1'b1;
  logic tracker_sweep_done = 1'b0;
  logic tracker_empty = 1'b1;

  // Outputs
  logic port_down;
  logic closed;
  logic intx_clear;
  logic sweep;
  logic finished;
  logic recovered;
  logic link_disable_req;
  logic hot_reset_req;
  contain_status_t status;
  logic contain_event;
  logic surprise_down;
  slot_event_t slot_event;

  pza_hotplug_port u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .active               (active),
      .dl_state             (dl_state),
      .link_disable         (link_disable),
      .secondary_reset      (secondary_reset),
      .power_enable         (power_enable),
      .upstream_reset       (upstream_reset),
      .error_event          (error_event),
      .contain_mask         (contain_mask),
      .contain_trigger      (contain_trigger),
      .contain_release      (contain_release),
      .slot_presence        (slot_presence),
      .slot_attention_button(slot_attention_button),
      .slot_power_fault     (slot_power_fault),
      .queues_empty         (queues_empty),
      .egress_stopped       (egress_stopped),
      .tracker_lookup_idle  (tracker_lookup_idle),
      .tracker_sweep_done   (tracker_sweep_done),
      .tracker_empty        (tracker_empty),
      .port_down            (port_down),
      .closed               (closed),
      .intx_clear           (intx_clear),
      .sweep                (sweep),
      .finished             (finished),
      .recovered            (recovered),
      .link_disable_req     (link_disable_req),
      .hot_reset_req        (hot_reset_req),
      .status               (status),
      .contain_event        (contain_event),
      .surprise_down        (surprise_down),
      .slot_event           (slot_event)
  );

  // Flag one unknown output
  task automatic check_known(string name, logic [7:0] value, string when);
    if ($isunknown(value)) begin
      $display("FAIL pza_hotplug_port_gate_tb: %s is %h %s", name, value, when);
      errors++;
    end
  endtask

  // Check every output, all of which are control
  task automatic check_outputs(string when);
    check_known("port_down", 8'(port_down), when);
    check_known("closed", 8'(closed), when);
    check_known("intx_clear", 8'(intx_clear), when);
    check_known("sweep", 8'(sweep), when);
    check_known("finished", 8'(finished), when);
    check_known("recovered", 8'(recovered), when);
    check_known("link_disable_req", 8'(link_disable_req), when);
    check_known("hot_reset_req", 8'(hot_reset_req), when);
    check_known("status", 8'(status), when);
    check_known("contain_event", 8'(contain_event), when);
    check_known("surprise_down", 8'(surprise_down), when);
    check_known("slot_event", 8'(slot_event), when);
  endtask

  initial begin
    $display("pza_hotplug_port_gate_tb: netlist from unknown state, %0d cycles in reset",
             ResetCycles);

    // Hold reset from time zero
    repeat (ResetCycles) @(posedge clk);

    // Check the outputs in reset, then release it away from the clock edge
    @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    $display("pza_hotplug_port_gate_tb: reset released at %0t", $time);

    // Check the idle outputs after each edge
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("in cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display("PASS pza_hotplug_port_gate_tb: every output known for %0d cycles after reset",
               CheckCycles);
    end else begin
      $display("FAIL pza_hotplug_port_gate_tb: %0d unknown outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
