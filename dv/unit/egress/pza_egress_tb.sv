// Egress transaction layer test

module pza_egress_tb;
  import pza_pkg::*;

  localparam int Benches = 10;
  localparam int WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  pza_egress_bench #(
      .SLOT(0),
      .MODE(LANE_MODE_X16),
      .SEED(1),
      .RESET_AT(900)
  ) u_upstream (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[0]),
      .error_count(bench_errors[0])
  );

  pza_egress_bench #(
      .SLOT(1),
      .MODE(LANE_MODE_X16),
      .SEED(2)
  ) u_down_x16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[1]),
      .error_count(bench_errors[1])
  );

  pza_egress_bench #(
      .SLOT(2),
      .MODE(LANE_MODE_X4),
      .SEED(3)
  ) u_wide_slot_x4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[2]),
      .error_count(bench_errors[2])
  );

  pza_egress_bench #(
      .SLOT(3),
      .MODE(LANE_MODE_X8),
      .SEED(4),
      .RESET_AT(700)
  ) u_down_x8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[3]),
      .error_count(bench_errors[3])
  );

  pza_egress_bench #(
      .SLOT(6),
      .MODE(LANE_MODE_X4),
      .SEED(5)
  ) u_down_x4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[4]),
      .error_count(bench_errors[4])
  );

  pza_egress_bench #(
      .SLOT(0),
      .MODE(LANE_MODE_X4),
      .SEED(6),
      .DOWN(1'b1)
  ) u_upstream_discard (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[5]),
      .error_count(bench_errors[5])
  );

  pza_egress_bench #(
      .SLOT(1),
      .MODE(LANE_MODE_X16),
      .SEED(7),
      .DOWN(1'b1)
  ) u_down_x16_port_down (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[6]),
      .error_count(bench_errors[6])
  );

  pza_egress_bench #(
      .SLOT(8),
      .MODE(LANE_MODE_X4),
      .SEED(8),
      .DOWN(1'b1)
  ) u_down_x4_port_down (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[7]),
      .error_count(bench_errors[7])
  );

  pza_egress_bench #(
      .SLOT(2),
      .MODE(LANE_MODE_X16),
      .SEED(9),
      .BACK_TO_BACK(1'b1)
  ) u_down_x16_packed (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[8]),
      .error_count(bench_errors[8])
  );

  pza_egress_bench #(
      .SLOT(4),
      .MODE(LANE_MODE_X8),
      .SEED(10),
      .BACK_TO_BACK(1'b1)
  ) u_down_x8_packed (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[9]),
      .error_count(bench_errors[9])
  );

  // Reset, run every slot, report
  initial begin
    $display(
        "pza_egress_tb: upstream x16, downstream x16, x8, x4 and x4 in a wide slot, port-down, packed");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_egress_tb: watchdog after %0d cycles, done %b", WatchdogCycles,
                 bench_done);
        $fatal(1);
      end
    join_any
    @(posedge clk);
    total_errors = 0;
    for (int index = 0; index < Benches; index++) total_errors += bench_errors[index];
    if (total_errors == 0) begin
      $display("PASS pza_egress_tb: every TLP merged, credited and tracked as expected");
    end else begin
      $display("FAIL pza_egress_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
