rtl/pza_pkg.sv
rtl/lib/pza_rr_arb.sv
rtl/sched/pza_sched_credit.sv
rtl/sched/pza_sched_egress.sv
rtl/sched/pza_sched.sv
