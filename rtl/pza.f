rtl/pza_pkg.sv
rtl/lib/pza_ram_1p.sv
rtl/lib/pza_ram_1p_flops.sv
rtl/lib/pza_ram_1p_macros.sv
rtl/lib/pza_ram_2p.sv
rtl/lib/pza_ram_2p_flops.sv
rtl/lib/pza_ram_2p_macros.sv
rtl/lib/pza_sync_2ff.sv
rtl/lib/pza_reset_sync.sv
rtl/lib/pza_fifo.sv
rtl/lib/pza_fifo_ram.sv
rtl/lib/pza_rr_arb.sv
rtl/ingress/pza_ingress_pkg.sv
rtl/ingress/pza_ingress_free_list.sv
rtl/ingress/pza_ingress_parse.sv
rtl/ingress/pza_ingress_hdr_rank.sv
rtl/ingress/pza_ingress_store_end.sv
rtl/ingress/pza_ingress_store_payload.sv
rtl/ingress/pza_ingress_store.sv
rtl/ingress/pza_ingress_route.sv
rtl/ingress/pza_ingress_record_fifo.sv
rtl/ingress/pza_ingress_check.sv
rtl/ingress/pza_ingress_reader_fetch.sv
rtl/ingress/pza_ingress_reader_release.sv
rtl/ingress/pza_ingress_reader_output.sv
rtl/ingress/pza_ingress_reader_start.sv
rtl/ingress/pza_ingress_reader_step.sv
rtl/ingress/pza_ingress_reader_take.sv
rtl/ingress/pza_ingress_reader.sv
rtl/ingress/pza_ingress_credit.sv
rtl/ingress/pza_ingress.sv
rtl/queue/pza_queue_pkg.sv
rtl/queue/pza_queue_enqueue.sv
rtl/queue/pza_queue_lists.sv
rtl/queue/pza_queue_egress.sv
rtl/queue/pza_queue.sv
rtl/sched/pza_sched_credit.sv
rtl/sched/pza_sched_egress.sv
rtl/sched/pza_sched.sv
rtl/xbar/pza_xbar_pkg.sv
rtl/xbar/pza_xbar_accept.sv
rtl/xbar/pza_xbar_output.sv
rtl/xbar/pza_xbar.sv
rtl/egress/pza_egress_pkg.sv
rtl/egress/pza_egress_credit.sv
rtl/egress/pza_egress_local.sv
rtl/egress/pza_egress_intx.sv
rtl/egress/pza_egress_tx.sv
rtl/egress/pza_egress.sv
rtl/link/pza_link_crc_pkg.sv
rtl/link/pza_link_rx_dllp.sv
rtl/link/pza_link_rx.sv
rtl/link/pza_link_tx.sv
rtl/link/pza_link_tx_pack.sv
rtl/link/pza_link_fc.sv
rtl/link/pza_link.sv
rtl/hotplug/pza_hotplug_pkg.sv
rtl/hotplug/pza_hotplug_pick.sv
rtl/hotplug/pza_hotplug_match.sv
rtl/hotplug/pza_hotplug_tracker.sv
rtl/hotplug/pza_hotplug_port.sv
rtl/hotplug/pza_hotplug.sv
rtl/mgmt/pza_mgmt_pkg.sv
rtl/mgmt/pza_mgmt_apb.sv
rtl/mgmt/pza_mgmt_counters.sv
rtl/mgmt/pza_mgmt_regs.sv
rtl/mgmt/pza_mgmt.sv
rtl/cfg/pza_cfg_pkg.sv
rtl/cfg/pza_cfg.sv
rtl/cfg/pza_cfg_aer.sv
rtl/cfg/pza_cfg_bridge.sv
rtl/cfg/pza_cfg_capability.sv
rtl/cfg/pza_cfg_header.sv
rtl/cfg/pza_cfg_message.sv
rtl/cfg/pza_cfg_reg.sv
rtl/cfg/pza_cfg_request.sv
rtl/cfg/pza_cfg_upstream.sv
rtl/pza_rx_align.sv
rtl/pza_lane_map.sv
rtl/pza_bank_pool.sv
rtl/pza_slice.sv
rtl/pza_top.sv
