rtl/mgmt/pza_mgmt_pkg.sv
rtl/mgmt/pza_mgmt_apb.sv
rtl/mgmt/pza_mgmt_counters.sv
rtl/mgmt/pza_mgmt_regs.sv
rtl/mgmt/pza_mgmt.sv
