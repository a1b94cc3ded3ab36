+define+PZA_ASAP7
-f rtl/lib.f
-f rtl/lib/checkers.f
-f rtl/lib/asap7/models.f
rtl/lib/tests/pza_ram_equiv_bench.sv
rtl/lib/tests/pza_ram_equiv_tb.sv
