# Library tests
TESTS += pza_rr_arb_tb:pza_rr_arb_tb:rtl/lib/tests/pza_rr_arb_tb.f
TESTS += pza_fifo_tb:pza_fifo_tb:rtl/lib/tests/pza_fifo_tb.f
TESTS += pza_sync_tb:pza_sync_tb:rtl/lib/tests/pza_sync_tb.f
TESTS += pza_ram_equiv_tb:pza_ram_equiv_tb:rtl/lib/tests/pza_ram_equiv_tb.f
