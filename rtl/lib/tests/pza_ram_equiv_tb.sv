// RAM macro equivalence test

module pza_ram_equiv_tb;

  localparam int Benches = 12;
  localparam int Widths[Benches] = '{1024, 128, 512, 256, 64, 1024, 128, 128, 256, 1024, 100, 512};
  localparam int Depths[Benches] = '{64, 2048, 100, 256, 32, 12, 320, 2048, 128, 4, 40, 16};
  localparam bit TwoPort[Benches] = '{
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b0,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1,
      1'b1
  };
  localparam int WatchdogCycles = 20000;

  // Small two-port tables that the ingress tiles below the flow's limit
  localparam int SmallBenches = 2;
  localparam int SmallWidths[SmallBenches] = '{32, 7};
  localparam int SmallDepths[SmallBenches] = '{112, 112};
  localparam int SmallFlopBits = 512;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches+SmallBenches-1:0] bench_done;
  int bench_errors[Benches+SmallBenches];
  int total_errors;

  always #5 clk = ~clk;

  for (genvar index = 0; index < Benches; index++) begin : g_bench
    pza_ram_equiv_bench #(
        .WIDTH   (Widths[index]),
        .DEPTH   (Depths[index]),
        .TWO_PORT(TwoPort[index])
    ) u_bench (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[index]),
        .error_count(bench_errors[index])
    );
  end

  for (genvar index = 0; index < SmallBenches; index++) begin : g_small_bench
    pza_ram_equiv_bench #(
        .WIDTH    (SmallWidths[index]),
        .DEPTH    (SmallDepths[index]),
        .TWO_PORT (1'b1),
        .FLOP_BITS(SmallFlopBits)
    ) u_bench (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[Benches+index]),
        .error_count(bench_errors[Benches+index])
    );
  end

  // Run every shape and report
  initial begin
`ifndef PZA_ASAP7
    $display("FAIL pza_ram_equiv_tb: built without PZA_ASAP7, so no macros are tiled");
    $fatal(1);
`endif
    $display("pza_ram_equiv_tb: %0d RAM shapes, tiled macros against flops",
             Benches + SmallBenches);
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    fork
      wait (&bench_done);
      begin
        repeat (WatchdogCycles) @(posedge clk);
        $display("FAIL pza_ram_equiv_tb: watchdog after %0d cycles", WatchdogCycles);
        $fatal(1);
      end
    join_any
    total_errors = 0;
    for (int index = 0; index < Benches + SmallBenches; index++) begin
      total_errors += bench_errors[index];
    end
    if (total_errors == 0) begin
      $display("PASS pza_ram_equiv_tb: tiled and flop RAMs read the same data");
    end else begin
      $display("FAIL pza_ram_equiv_tb: %0d errors", total_errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
