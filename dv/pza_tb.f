--timescale 1ps/1ps
-f rtl/pza.f
-f rtl/checkers.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/pza_apb_if.sv
dv/tb/pza_dv_pkg.sv
dv/tb/pza_tb.sv
dv/tb/pza_dv_latency_monitor.sv
dv/tb/pza_dv_cover_monitor.sv
dv/tb/pza_dv_throughput_monitor.sv
