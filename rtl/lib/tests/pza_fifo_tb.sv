// FIFO test

module pza_fifo_tb;

  localparam int Benches = 5;
  localparam int Widths[Benches] = '{16, 64, 8, 128, 1024};
  localparam int Depths[Benches] = '{2, 4, 16, 64, 16};
  localparam bit UseRam[Benches] = '{1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
  localparam int WatchdogCycles = 50000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  for (genvar index = 0; index < Benches; index++) begin : g_bench
    pza_fifo_bench #(
        .WIDTH  (Widths[index]),
        .DEPTH  (Depths[index]),
        .USE_RAM(UseRam[index])
    ) u_bench (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[index]),
        .error_count(bench_errors[index])
    );
  end

  // Reset, reset again in mid-traffic, run to the end
  initial begin
    $display("pza_fifo_tb: %0d FIFOs, flop and RAM backed", Benches);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2500) @(posedge clk);
    $display("pza_fifo_tb: reset in mid-traffic");
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_fifo_tb: watchdog after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    join_any
    total_errors = 0;
    for (int index = 0; index < Benches; index++) total_errors += bench_errors[index];
    if (total_errors == 0) begin
      $display("PASS pza_fifo_tb: data in order, no loss, full rate");
    end else begin
      $display("FAIL pza_fifo_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
