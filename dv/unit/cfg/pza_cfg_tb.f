-f dv/unit/cfg/rtl.f
rtl/cfg/pza_cfg_checker.sv
rtl/lib/pza_rr_arb_checker.sv
+incdir+dv/unit/cfg
dv/unit/cfg/pza_cfg_tb.sv
