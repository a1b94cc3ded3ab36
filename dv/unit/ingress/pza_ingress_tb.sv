// Ingress unit test

module pza_ingress_tb;
  import pza_pkg::*;

  localparam int Benches = 4;
  localparam int WatchdogCycles = 150000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  pza_ingress_bench #(
      .SLOT(0),
      .MODE(LANE_MODE_X16),
      .SEED(11)
  ) u_upstream (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[0]),
      .error_count(bench_errors[0])
  );

  pza_ingress_bench #(
      .SLOT(1),
      .MODE(LANE_MODE_X16),
      .SEED(12)
  ) u_downstream (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[1]),
      .error_count(bench_errors[1])
  );

  pza_ingress_bench #(
      .SLOT(3),
      .MODE(LANE_MODE_X8),
      .SEED(13)
  ) u_x8 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[2]),
      .error_count(bench_errors[2])
  );

  pza_ingress_bench #(
      .SLOT(5),
      .MODE(LANE_MODE_X4),
      .SEED(14)
  ) u_x4 (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[3]),
      .error_count(bench_errors[3])
  );

  // Reset, run the slots, report
  initial begin
    $display("pza_ingress_tb: x16 upstream, x16, x8 and x4 downstream slots with random TLPs");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_ingress_tb: watchdog after %0d cycles, done %b", WatchdogCycles,
                 bench_done);
        $fatal(1);
      end
    join_any
    disable fork;
    total_errors = 0;
    for (int bench = 0; bench < Benches; bench++) total_errors += bench_errors[bench];
    if (total_errors == 0) begin
      $display("PASS pza_ingress_tb");
    end else begin
      $display("FAIL pza_ingress_tb: %0d errors", total_errors);
    end
    $finish;
  end

endmodule
