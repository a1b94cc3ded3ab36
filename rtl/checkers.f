rtl/cfg/pza_cfg_checker.sv
rtl/egress/pza_egress_checker.sv
rtl/egress/pza_egress_credit_checker.sv
rtl/egress/pza_egress_intx_checker.sv
rtl/egress/pza_egress_local_checker.sv
rtl/hotplug/pza_hotplug_checker.sv
rtl/hotplug/pza_hotplug_tracker_checker.sv
rtl/ingress/pza_ingress_check_checker.sv
rtl/ingress/pza_ingress_checker.sv
rtl/ingress/pza_ingress_credit_checker.sv
rtl/ingress/pza_ingress_free_list_checker.sv
rtl/ingress/pza_ingress_reader_checker.sv
rtl/ingress/pza_ingress_reader_release_checker.sv
rtl/ingress/pza_ingress_reader_fetch_checker.sv
rtl/ingress/pza_ingress_reader_take_checker.sv
rtl/ingress/pza_ingress_reader_output_checker.sv
rtl/ingress/pza_ingress_record_fifo_checker.sv
rtl/ingress/pza_ingress_store_checker.sv
rtl/ingress/pza_ingress_store_payload_checker.sv
rtl/link/pza_link_checker.sv
rtl/mgmt/pza_mgmt_checker.sv
rtl/queue/pza_queue_checker.sv
rtl/queue/pza_queue_egress_checker.sv
rtl/queue/pza_queue_enqueue_checker.sv
rtl/queue/pza_queue_lists_checker.sv
rtl/sched/pza_sched_checker.sv
rtl/sched/pza_sched_credit_checker.sv
rtl/sched/pza_sched_egress_checker.sv
rtl/xbar/pza_xbar_checker.sv
rtl/xbar/pza_xbar_output_checker.sv
rtl/lib/pza_fifo_checker.sv
rtl/lib/pza_rr_arb_checker.sv
rtl/lib/pza_ram_1p_checker.sv
rtl/pza_rx_align_checker.sv
