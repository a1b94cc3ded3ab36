// Egress transaction layer test

module pza_egress_tb
  import pza_pkg::*;
#(
    parameter int NETLIST_SLOT = -1
);

  localparam int Benches = 15;
  localparam int WatchdogCycles = 200000;

  // On a gate-level netlist, which has no SLOT parameter, run only the benches
  // whose slot builds the same logic as the netlist's slot. Slots of one width
  // differ in nothing else, and slot 0 alone aggregates INTx.
  function automatic bit runs_on_netlist(int unsigned slot);
    if (NETLIST_SLOT < 0) return 1'b1;
    if ((slot == 0) != (NETLIST_SLOT == 0)) return 1'b0;
    return slot_dw(slot) == slot_dw(NETLIST_SLOT);
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [Benches-1:0] bench_runs;
  logic [Benches-1:0] bench_done;
  int bench_errors[Benches];
  int total_errors;

  always #5 clk = ~clk;

  if (runs_on_netlist(0)) begin : g_upstream
    assign bench_runs[0] = 1'b1;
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
  end else begin : g_upstream_skipped
    assign bench_runs[0]   = 1'b0;
    assign bench_done[0]   = 1'b1;
    assign bench_errors[0] = 0;
  end

  if (runs_on_netlist(1)) begin : g_down_x16
    assign bench_runs[1] = 1'b1;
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
  end else begin : g_down_x16_skipped
    assign bench_runs[1]   = 1'b0;
    assign bench_done[1]   = 1'b1;
    assign bench_errors[1] = 0;
  end

  if (runs_on_netlist(2)) begin : g_wide_slot_x4
    assign bench_runs[2] = 1'b1;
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
  end else begin : g_wide_slot_x4_skipped
    assign bench_runs[2]   = 1'b0;
    assign bench_done[2]   = 1'b1;
    assign bench_errors[2] = 0;
  end

  if (runs_on_netlist(3)) begin : g_down_x8
    assign bench_runs[3] = 1'b1;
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
  end else begin : g_down_x8_skipped
    assign bench_runs[3]   = 1'b0;
    assign bench_done[3]   = 1'b1;
    assign bench_errors[3] = 0;
  end

  if (runs_on_netlist(6)) begin : g_down_x4
    assign bench_runs[4] = 1'b1;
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
  end else begin : g_down_x4_skipped
    assign bench_runs[4]   = 1'b0;
    assign bench_done[4]   = 1'b1;
    assign bench_errors[4] = 0;
  end

  if (runs_on_netlist(0)) begin : g_upstream_discard
    assign bench_runs[5] = 1'b1;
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
  end else begin : g_upstream_discard_skipped
    assign bench_runs[5]   = 1'b0;
    assign bench_done[5]   = 1'b1;
    assign bench_errors[5] = 0;
  end

  if (runs_on_netlist(1)) begin : g_down_x16_port_down
    assign bench_runs[6] = 1'b1;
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
  end else begin : g_down_x16_port_down_skipped
    assign bench_runs[6]   = 1'b0;
    assign bench_done[6]   = 1'b1;
    assign bench_errors[6] = 0;
  end

  if (runs_on_netlist(8)) begin : g_down_x4_port_down
    assign bench_runs[7] = 1'b1;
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
  end else begin : g_down_x4_port_down_skipped
    assign bench_runs[7]   = 1'b0;
    assign bench_done[7]   = 1'b1;
    assign bench_errors[7] = 0;
  end

  if (runs_on_netlist(2)) begin : g_down_x16_packed
    assign bench_runs[8] = 1'b1;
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
  end else begin : g_down_x16_packed_skipped
    assign bench_runs[8]   = 1'b0;
    assign bench_done[8]   = 1'b1;
    assign bench_errors[8] = 0;
  end

  if (runs_on_netlist(4)) begin : g_down_x8_packed
    assign bench_runs[9] = 1'b1;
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
  end else begin : g_down_x8_packed_skipped
    assign bench_runs[9]   = 1'b0;
    assign bench_done[9]   = 1'b1;
    assign bench_errors[9] = 0;
  end

  if (runs_on_netlist(3)) begin : g_down_x8_join
    assign bench_runs[12] = 1'b1;
    pza_egress_bench #(
        .SLOT(3),
        .MODE(LANE_MODE_X8),
        .SEED(13),
        .BACK_TO_BACK(1'b1),
        .JOIN(1'b1)
    ) u_down_x8_join (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[12]),
        .error_count(bench_errors[12])
    );
  end else begin : g_down_x8_join_skipped
    assign bench_runs[12]   = 1'b0;
    assign bench_done[12]   = 1'b1;
    assign bench_errors[12] = 0;
  end

  if (runs_on_netlist(6)) begin : g_down_x4_join
    assign bench_runs[13] = 1'b1;
    pza_egress_bench #(
        .SLOT(6),
        .MODE(LANE_MODE_X4),
        .SEED(14),
        .BACK_TO_BACK(1'b1),
        .JOIN(1'b1)
    ) u_down_x4_join (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[13]),
        .error_count(bench_errors[13])
    );
  end else begin : g_down_x4_join_skipped
    assign bench_runs[13]   = 1'b0;
    assign bench_done[13]   = 1'b1;
    assign bench_errors[13] = 0;
  end

  if (runs_on_netlist(1)) begin : g_down_x16_join
    assign bench_runs[14] = 1'b1;
    pza_egress_bench #(
        .SLOT(1),
        .MODE(LANE_MODE_X16),
        .SEED(15),
        .BACK_TO_BACK(1'b1),
        .JOIN(1'b1)
    ) u_down_x16_join (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[14]),
        .error_count(bench_errors[14])
    );
  end else begin : g_down_x16_join_skipped
    assign bench_runs[14]   = 1'b0;
    assign bench_done[14]   = 1'b1;
    assign bench_errors[14] = 0;
  end

  if (runs_on_netlist(1)) begin : g_down_x16_fill
    assign bench_runs[10] = 1'b1;
    pza_egress_bench #(
        .SLOT(1),
        .MODE(LANE_MODE_X16),
        .SEED(11),
        .TRACKER_SIZE(256),
        .FILL(1'b1)
    ) u_down_x16_fill (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[10]),
        .error_count(bench_errors[10])
    );
  end else begin : g_down_x16_fill_skipped
    assign bench_runs[10]   = 1'b0;
    assign bench_done[10]   = 1'b1;
    assign bench_errors[10] = 0;
  end

  if (runs_on_netlist(0)) begin : g_upstream_intx
    assign bench_runs[11] = 1'b1;
    pza_egress_bench #(
        .SLOT(0),
        .MODE(LANE_MODE_X4),
        .SEED(12),
        .INTX_CASES(1'b1)
    ) u_upstream_intx (
        .clk        (clk),
        .rst_n      (rst_n),
        .done       (bench_done[11]),
        .error_count(bench_errors[11])
    );
  end else begin : g_upstream_intx_skipped
    assign bench_runs[11]   = 1'b0;
    assign bench_done[11]   = 1'b1;
    assign bench_errors[11] = 0;
  end

  // Reset, run every slot, report
  initial begin
    $display(
        "pza_egress_tb: upstream x16, downstream x16, x8, x4 and x4 in a wide slot, port-down, packed, joined at x16, x8 and x4, tracker fill, INTx cases");
    repeat (4) @(posedge clk);
    if (NETLIST_SLOT >= 0) begin
      $display("pza_egress_tb: netlist of slot %0d, running benches %b", NETLIST_SLOT, bench_runs);
      if (bench_runs == '0) begin
        $display("FAIL pza_egress_tb: no bench runs on a slot %0d netlist", NETLIST_SLOT);
        $fatal(1);
      end
    end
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
