rtl/pza_pkg.sv
rtl/queue/pza_queue_pkg.sv
-f rtl/lib.f
-f rtl/lib/checkers.f
-f rtl/ingress/ingress.f
-f rtl/ingress/checkers.f
dv/unit/ingress/pza_ingress_bench.sv
dv/unit/ingress/pza_ingress_tb.sv
