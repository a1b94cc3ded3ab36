-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/pza_pkg.sv
rtl/sched/pza_sched_credit.sv
rtl/sched/pza_sched_egress.sv
rtl/sched/pza_sched.sv
rtl/sched/pza_sched_checker.sv
rtl/sched/pza_sched_egress_checker.sv
rtl/sched/pza_sched_credit_checker.sv
dv/unit/sched/pza_sched_tb.sv
