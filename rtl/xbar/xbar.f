rtl/xbar/pza_xbar_pkg.sv
rtl/xbar/pza_xbar_accept.sv
rtl/xbar/pza_xbar_output.sv
rtl/xbar/pza_xbar.sv
