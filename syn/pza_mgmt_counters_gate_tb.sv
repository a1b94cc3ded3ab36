// Port counters netlist reset test

`timescale 1ns / 10ps

module pza_mgmt_counters_gate_tb;
  import pza_pkg::*;
  import pza_mgmt_pkg::*;

  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #0.938 clk = ~clk;

  // Idle active port, reading each word in turn
  logic active = 1'b1;
  count_event_t ingress_count = '0;
  count_event_t egress_count = '0;
  error_event_t link_error = '0;
  link_error_count_t link_error_count = '0;
  error_event_t ingress_error = '0;
  error_event_t hotplug_error = '0;
  error_event_t cfg_error = '0;
  logic clear_valid = 1'b0;
  logic [COUNT_WORD_W-1:0] clear_word = '0;
  logic [COUNT_WORD_W-1:0] read_word = '0;

  // Outputs
  logic [31:0] read_low;
  logic [31:0] read_high;
  logic read_carry;

  pza_mgmt_counters u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .active       (active),
      .ingress_count(ingress_count),
      .egress_count (egress_count),
      .link_error   (link_error),
      .link_error_count(link_error_count),
      .ingress_error(ingress_error),
      .hotplug_error(hotplug_error),
      .cfg_error    (cfg_error),
      .clear_valid  (clear_valid),
      .clear_word   (clear_word),
      .read_word    (read_word),
      .read_low     (read_low),
      .read_high    (read_high),
      .read_carry   (read_carry)
  );

  // Flag one unknown output
  task automatic check_known(string name, logic [31:0] value, string when);
    if ($isunknown(value)) begin
      $display("FAIL pza_mgmt_counters_gate_tb: %s is %h %s", name, value, when);
      errors++;
    end
  endtask

  // Check the word read, because every counter is reset
  task automatic check_outputs(string when);
    check_known("read_low", read_low, when);
    check_known("read_high", read_high, when);
    check_known("read_carry", 32'(read_carry), when);
  endtask

  initial begin
    $display("pza_mgmt_counters_gate_tb: netlist from unknown state, %0d cycles in reset",
             ResetCycles);

    // Hold reset from time zero
    repeat (ResetCycles) @(posedge clk);

    // Check the outputs in reset, then release it away from the clock edge
    @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    $display("pza_mgmt_counters_gate_tb: reset released at %0t", $time);

    // Read a different word after each edge
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("in cycle %0d after reset, word %0d", cycle, read_word));
      read_word = COUNT_WORD_W'(cycle + 1);
      #0.1 check_outputs($sformatf("reading word %0d", read_word));
    end

    if (errors == 0) begin
      $display("PASS pza_mgmt_counters_gate_tb: every word known for %0d cycles after reset",
               CheckCycles);
    end else begin
      $display("FAIL pza_mgmt_counters_gate_tb: %0d unknown outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
