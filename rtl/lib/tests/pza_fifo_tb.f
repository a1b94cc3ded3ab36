-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/lib/tests/pza_fifo_bench.sv
rtl/lib/tests/pza_fifo_tb.sv
