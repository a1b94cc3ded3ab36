// Crossbar test

module pza_xbar_tb;
  import pza_pkg::*;

  localparam int Benches = 3;
  localparam int WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  pza_xbar_bench #(
      .MODE(LANE_MODE_X16),
      .SEED(1)
  ) u_x16 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[0]),
      .error_count(bench_errors[0])
  );

  pza_xbar_bench #(
      .MODE(LANE_MODE_X8),
      .SEED(2),
      .RESET_AT(600)
  ) u_x8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[1]),
      .error_count(bench_errors[1])
  );

  pza_xbar_bench #(
      .MODE(LANE_MODE_X4),
      .SEED(3)
  ) u_x4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[2]),
      .error_count(bench_errors[2])
  );

  // Reset, run every strap, report
  initial begin
    $display("pza_xbar_tb: x16, x8 and x4 straps with directed and random takes");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_xbar_tb: watchdog after %0d cycles, done %b", WatchdogCycles,
                 bench_done);
        $fatal(1);
      end
    join_any
    @(posedge clk);
    total_errors = 0;
    for (int index = 0; index < Benches; index++) total_errors += bench_errors[index];
    if (total_errors == 0) begin
      $display(
          "PASS pza_xbar_tb: every take accepted as modeled, every packet delivered in accept order or discarded");
    end else begin
      $display("FAIL pza_xbar_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
