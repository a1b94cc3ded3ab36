// Tracker picker netlist reset test

`timescale 1ns / 10ps

module pza_hotplug_pick_gate_tb;

  localparam int unsigned Entries = 256;
  localparam int unsigned IndexWidth = $clog2(Entries);
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #0.938 clk = ~clk;

  // Empty tracker, picking every cycle after reset
  logic [Entries-1:0] busy = '0;
  logic pick_enable = 1'b0;

  // Outputs
  logic pick_valid;
  logic [IndexWidth-1:0] pick_index;

  pza_hotplug_pick u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .busy       (busy),
      .pick_enable(pick_enable),
      .pick_valid (pick_valid),
      .pick_index (pick_index)
  );

  // Flag an unknown valid, or an unknown index while valid
  task automatic check_outputs(string when);
    if ($isunknown(pick_valid) || (pick_valid === 1'b1 && $isunknown(pick_index))) begin
      $display("FAIL pza_hotplug_pick_gate_tb: valid %b index %h %s", pick_valid, pick_index, when);
      errors++;
    end
  endtask

  initial begin
    $display("pza_hotplug_pick_gate_tb: netlist from unknown state, %0d cycles in reset",
             ResetCycles);

    // Hold reset from time zero
    repeat (ResetCycles) @(posedge clk);

    // Check the outputs in reset, then release it away from the clock edge
    @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    pick_enable = 1'b1;
    $display("pza_hotplug_pick_gate_tb: reset released at %0t", $time);

    // Check the outputs after each edge while picks are taken
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("in cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display(
          "PASS pza_hotplug_pick_gate_tb: every control output known for %0d cycles after reset",
          CheckCycles);
    end else begin
      $display("FAIL pza_hotplug_pick_gate_tb: %0d unknown control outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
