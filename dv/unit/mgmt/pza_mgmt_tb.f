-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/pza_pkg.sv
-f rtl/mgmt/mgmt.f
-f rtl/mgmt/checkers.f
dv/unit/mgmt/pza_mgmt_tb.sv
