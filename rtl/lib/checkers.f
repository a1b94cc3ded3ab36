rtl/lib/pza_fifo_checker.sv
rtl/lib/pza_rr_arb_checker.sv
rtl/lib/pza_ram_1p_checker.sv
