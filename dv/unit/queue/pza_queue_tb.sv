// Ordering queue unit test

module pza_queue_tb;

  import pza_pkg::*;

  localparam int Benches = 2;
  localparam int WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  // Upstream slot with eight x4 ports below, and an x16 downstream slot
  pza_queue_bench #(
      .SLOT     (0),
      .LANE_MODE(LANE_MODE_X4)
  ) u_upstream (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[0]),
      .error_count(bench_errors[0])
  );

  pza_queue_bench #(
      .SLOT     (1),
      .LANE_MODE(LANE_MODE_X16)
  ) u_downstream (
      .clk        (clk),
      .rst_n      (rst_n),
      .done       (bench_done[1]),
      .error_count(bench_errors[1])
  );

  // Reset, run both slots, report
  initial begin
    $display("pza_queue_tb: upstream slot in x4 mode and downstream slot 1 in x16 mode");
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_queue_tb: watchdog after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    join_any
    total_errors = bench_errors[0] + bench_errors[1];
    if (total_errors == 0) begin
      $display("PASS pza_queue_tb: ordering, broadcast, drain and switch-built entries");
    end else begin
      $display("FAIL pza_queue_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
