rtl/mgmt/pza_mgmt_checker.sv
