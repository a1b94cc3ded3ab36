rtl/link/pza_link_checker.sv
