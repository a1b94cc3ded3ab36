-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/pza_pkg.sv
-f rtl/xbar/xbar.f
rtl/xbar/pza_xbar_output_checker.sv
rtl/xbar/pza_xbar_checker.sv
dv/unit/xbar/pza_xbar_bench.sv
dv/unit/xbar/pza_xbar_tb.sv
