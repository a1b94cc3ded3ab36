-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/pza_pkg.sv
rtl/queue/pza_queue_pkg.sv
rtl/queue/pza_queue_enqueue.sv
rtl/queue/pza_queue_lists.sv
rtl/queue/pza_queue_egress.sv
rtl/queue/pza_queue.sv
rtl/queue/pza_queue_checker.sv
rtl/queue/pza_queue_enqueue_checker.sv
rtl/queue/pza_queue_lists_checker.sv
rtl/queue/pza_queue_egress_checker.sv
dv/unit/queue/pza_queue_bench.sv
dv/unit/queue/pza_queue_tb.sv
