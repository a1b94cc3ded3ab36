# Scheduler tests
TESTS += pza_sched_tb:pza_sched_tb:dv/unit/sched/pza_sched_tb.f
