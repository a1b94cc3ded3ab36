-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/lib/tests/pza_sync_tb.sv
