rtl/pza_pkg.sv
rtl/link/pza_link_crc_pkg.sv
rtl/link/pza_link_rx_dllp.sv
rtl/link/pza_link_rx.sv
rtl/link/pza_link_tx.sv
rtl/link/pza_link_tx_pack.sv
rtl/link/pza_link_fc.sv
rtl/link/pza_link.sv
