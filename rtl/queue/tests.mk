# Ordering queue tests
TESTS += pza_queue_tb:pza_queue_tb:dv/unit/queue/pza_queue_tb.f
