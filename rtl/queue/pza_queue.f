rtl/pza_pkg.sv
rtl/lib/pza_ram_2p_flops.sv
rtl/lib/pza_ram_2p_macros.sv
rtl/lib/pza_ram_2p.sv
rtl/lib/pza_fifo.sv
rtl/queue/pza_queue_pkg.sv
rtl/queue/pza_queue_enqueue.sv
rtl/queue/pza_queue_lists.sv
rtl/queue/pza_queue_egress.sv
rtl/queue/pza_queue.sv
