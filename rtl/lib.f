rtl/lib/pza_ram_1p.sv
rtl/lib/pza_ram_1p_flops.sv
rtl/lib/pza_ram_1p_macros.sv
rtl/lib/pza_ram_2p.sv
rtl/lib/pza_ram_2p_flops.sv
rtl/lib/pza_ram_2p_macros.sv
rtl/lib/pza_sync_2ff.sv
rtl/lib/pza_reset_sync.sv
rtl/lib/pza_fifo.sv
rtl/lib/pza_fifo_ram.sv
rtl/lib/pza_rr_arb.sv
