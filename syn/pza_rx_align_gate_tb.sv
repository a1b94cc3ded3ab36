// Receive alignment netlist reset test

`timescale 1ns / 10ps

module pza_rx_align_gate_tb;
  import pza_pkg::*;

  localparam int unsigned DW = MAX_DW;
  localparam int unsigned BITS = DW * DW_BITS;
  localparam int unsigned LANE_DW_W = $clog2(DW + 1);
  localparam int ResetCycles = 8;
  localparam int CheckCycles = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   errors = 0;

  always #0.938 clk = ~clk;

  // Idle link at the full x16 width
  logic [LANE_DW_W-1:0] strap_lane_dw = LANE_DW_W'(DW);
  logic link_align_flush = 1'b0;
  logic link_align_valid = 1'b0;
  logic [BITS-1:0] link_align_data = '0;
  logic [DW-1:0] link_align_dw_valid = '0;
  logic [DW-1:0] link_align_start = '0;
  logic [DW-1:0] link_align_end = '0;
  logic [DW-1:0] link_align_end_good = '0;

  // Outputs
  logic align_ingress_valid;
  logic [BITS-1:0] align_ingress_data;
  logic [DW-1:0] align_ingress_dw_valid;
  logic [DW-1:0] align_ingress_start;
  logic [DW-1:0] align_ingress_end;
  logic [DW-1:0] align_ingress_end_good;

  pza_rx_align u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strap_lane_dw         (strap_lane_dw),
      .link_align_flush      (link_align_flush),
      .link_align_valid      (link_align_valid),
      .link_align_data       (link_align_data),
      .link_align_dw_valid   (link_align_dw_valid),
      .link_align_start      (link_align_start),
      .link_align_end        (link_align_end),
      .link_align_end_good   (link_align_end_good),
      .align_ingress_valid   (align_ingress_valid),
      .align_ingress_data    (align_ingress_data),
      .align_ingress_dw_valid(align_ingress_dw_valid),
      .align_ingress_start   (align_ingress_start),
      .align_ingress_end     (align_ingress_end),
      .align_ingress_end_good(align_ingress_end_good)
  );

  // Flag one unknown control output
  task automatic check_known(string name, logic [DW-1:0] value, string when);
    if ($isunknown(value)) begin
      $display("FAIL pza_rx_align_gate_tb: %s is %h %s", name, value, when);
      errors++;
    end
  endtask

  // Check every output but the data bus, which follows the link data
  task automatic check_outputs(string when);
    check_known("align_ingress_valid", DW'(align_ingress_valid), when);
    check_known("align_ingress_dw_valid", align_ingress_dw_valid, when);
    check_known("align_ingress_start", align_ingress_start, when);
    check_known("align_ingress_end", align_ingress_end, when);
    check_known("align_ingress_end_good", align_ingress_end_good, when);
  endtask

  initial begin
    $display("pza_rx_align_gate_tb: netlist from unknown state, %0d cycles in reset", ResetCycles);

    // Hold reset from time zero
    repeat (ResetCycles) @(posedge clk);

    // Check the outputs in reset, then release it away from the clock edge
    @(negedge clk);
    check_outputs("in reset");
    rst_n = 1'b1;
    $display("pza_rx_align_gate_tb: reset released at %0t", $time);

    // Check the idle outputs after each edge
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("in cycle %0d after reset", cycle));
    end

    if (errors == 0) begin
      $display("PASS pza_rx_align_gate_tb: every control output known for %0d cycles after reset",
               CheckCycles);
    end else begin
      $display("FAIL pza_rx_align_gate_tb: %0d unknown control outputs", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
