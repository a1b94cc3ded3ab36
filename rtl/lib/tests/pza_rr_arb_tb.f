-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/lib/tests/pza_rr_arb_bench.sv
rtl/lib/tests/pza_rr_arb_tb.sv
