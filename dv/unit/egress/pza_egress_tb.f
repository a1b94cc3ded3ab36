-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/pza_pkg.sv
-f rtl/egress/egress.f
rtl/egress/pza_egress_checker.sv
rtl/egress/pza_egress_local_checker.sv
rtl/egress/pza_egress_credit_checker.sv
rtl/egress/pza_egress_intx_checker.sv
dv/unit/egress/pza_egress_bench.sv
dv/unit/egress/pza_egress_tb.sv
