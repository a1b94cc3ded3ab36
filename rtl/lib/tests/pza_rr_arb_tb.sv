// Round-robin arbiter test

module pza_rr_arb_tb;

  localparam int Benches = 11;
  localparam int Sizes[Benches] = '{1, 2, 3, 4, 5, 6, 7, 8, 9, 12, 16};
  localparam int WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  for (genvar index = 0; index < Benches; index++) begin : g_bench
    pza_rr_arb_bench #(
        .N(Sizes[index])
    ) u_bench (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[index]),
        .error_count(bench_errors[index])
    );
  end

  // Reset, run every size, report
  initial begin
    $display("pza_rr_arb_tb: %0d sizes from 1 to 16 requesters", Benches);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_rr_arb_tb: watchdog after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    join_any
    total_errors = 0;
    for (int index = 0; index < Benches; index++) total_errors += bench_errors[index];
    if (total_errors == 0) begin
      $display("PASS pza_rr_arb_tb: every held request granted within N grants");
    end else begin
      $display("FAIL pza_rr_arb_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
