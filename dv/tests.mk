# Testbench tests of the switch

TESTS += tb_dv_selftest:pza_tb:dv/pza_tb.f
tb_dv_selftest_ARGS := +test=tb_dv_selftest

TESTS += tb_env_model_x16:pza_tb:dv/pza_tb.f
tb_env_model_x16_ARGS := +test=tb_main_x16 +dut=model +lane_mode=0 +tx_stall=5

TESTS += tb_main_x16:pza_tb:dv/pza_tb.f
tb_main_x16_ARGS := +test=tb_main_x16 +lane_mode=0 +tx_stall=5

TESTS += tb_latency:pza_tb:dv/pza_tb.f
tb_latency_ARGS := +test=tb_latency +lane_mode=0

TESTS += tb_main_x8:pza_tb:dv/pza_tb.f
tb_main_x8_ARGS := +test=tb_main_x8 +lane_mode=1 +tx_stall=5

TESTS += tb_main_x4:pza_tb:dv/pza_tb.f
tb_main_x4_ARGS := +test=tb_main_x4 +lane_mode=2 +tx_stall=5

TESTS += tb_link_faults:pza_tb:dv/pza_tb.f
tb_link_faults_ARGS := +test=tb_link_faults +lane_mode=0

TESTS += tb_ordering:pza_tb:dv/pza_tb.f
tb_ordering_ARGS := +test=tb_ordering +lane_mode=0

TESTS += tb_broadcast:pza_tb:dv/pza_tb.f
tb_broadcast_ARGS := +test=tb_broadcast +lane_mode=2

TESTS += tb_containment:pza_tb:dv/pza_tb.f
tb_containment_ARGS := +test=tb_containment +lane_mode=0

TESTS += tb_contain_cut_through:pza_tb:dv/pza_tb.f
tb_contain_cut_through_ARGS := +test=tb_contain_cut_through +lane_mode=2

TESTS += tb_contain_link_up:pza_tb:dv/pza_tb.f
tb_contain_link_up_ARGS := +test=tb_contain_link_up +lane_mode=0

TESTS += tb_resets:pza_tb:dv/pza_tb.f
tb_resets_ARGS := +test=tb_resets +lane_mode=0

TESTS += tb_resets_x8:pza_tb:dv/pza_tb.f
tb_resets_x8_ARGS := +test=tb_resets +lane_mode=1

TESTS += tb_resets_x4:pza_tb:dv/pza_tb.f
tb_resets_x4_ARGS := +test=tb_resets +lane_mode=2

TESTS += tb_pme_gather:pza_tb:dv/pza_tb.f
tb_pme_gather_ARGS := +test=tb_pme_gather +lane_mode=2

TESTS += tb_window_move:pza_tb:dv/pza_tb.f
tb_window_move_ARGS := +test=tb_window_move +lane_mode=0

TESTS += tb_surprise_down:pza_tb:dv/pza_tb.f
tb_surprise_down_ARGS := +test=tb_surprise_down +lane_mode=2

TESTS += tb_intx:pza_tb:dv/pza_tb.f
tb_intx_ARGS := +test=tb_intx +lane_mode=2

TESTS += tb_main_x16_scaled:pza_tb:dv/pza_tb.f
tb_main_x16_scaled_ARGS := +test=tb_main_x16 +lane_mode=0 +scaled_fc

TESTS += tb_hotplug:pza_tb:dv/pza_tb.f
tb_hotplug_ARGS := +test=tb_hotplug +lane_mode=1

TESTS += tb_throughput:pza_tb:dv/pza_tb.f
tb_throughput_ARGS := +test=tb_throughput +lane_mode=2 +max_cycles=400000 +row_hold

TESTS_FULL += tb_throughput_full:pza_tb:dv/pza_tb.f
tb_throughput_full_ARGS := +test=tb_throughput +lane_mode=2 +measure_cycles=200000 +max_cycles=1000000 +row_hold

TESTS += tb_throughput_x16:pza_tb:dv/pza_tb.f
tb_throughput_x16_ARGS := +test=tb_throughput +lane_mode=0 +max_cycles=400000 +row_hold

TESTS += tb_throughput_x8:pza_tb:dv/pza_tb.f
tb_throughput_x8_ARGS := +test=tb_throughput +lane_mode=1 +max_cycles=400000 +row_hold

TESTS_FULL += tb_throughput_x16_full:pza_tb:dv/pza_tb.f
tb_throughput_x16_full_ARGS := +test=tb_throughput +lane_mode=0 +measure_cycles=200000 +max_cycles=1000000 +row_hold

TESTS_FULL += tb_throughput_x8_full:pza_tb:dv/pza_tb.f
tb_throughput_x8_full_ARGS := +test=tb_throughput +lane_mode=1 +measure_cycles=200000 +max_cycles=1000000 +row_hold

TESTS += tb_lost_request_x16:pza_tb:dv/pza_tb.f
tb_lost_request_x16_ARGS := +test=tb_lost_request +lane_mode=0

TESTS += tb_lost_request_x4:pza_tb:dv/pza_tb.f
tb_lost_request_x4_ARGS := +test=tb_lost_request +lane_mode=2

TESTS += tb_intx_order:pza_tb:dv/pza_tb.f
tb_intx_order_ARGS := +test=tb_intx_order +lane_mode=2

TESTS += tb_intx_order_two_headers:pza_tb:dv/pza_tb.f
tb_intx_order_two_headers_ARGS := +test=tb_intx_order +lane_mode=2 +root_posted_headers=2

TESTS += tb_credit_rate_scaled:pza_tb:dv/pza_tb.f
tb_credit_rate_scaled_ARGS := +test=tb_credit_rate +lane_mode=0 +scaled_fc

TESTS += tb_credit_rate_unscaled:pza_tb:dv/pza_tb.f
tb_credit_rate_unscaled_ARGS := +test=tb_credit_rate +lane_mode=0

TESTS += tb_header_banks:pza_tb:dv/pza_tb.f
tb_header_banks_ARGS := +test=tb_header_banks +lane_mode=2

TESTS += tb_port_down_writes:pza_tb:dv/pza_tb.f
tb_port_down_writes_ARGS := +test=tb_port_down_writes +lane_mode=0

TESTS += tb_routing:pza_tb:dv/pza_tb.f
tb_routing_ARGS := +test=tb_routing +lane_mode=0

TESTS += tb_fabric_x4:pza_tb:dv/pza_tb.f
tb_fabric_x4_ARGS := +test=tb_fabric +lane_mode=2

TESTS += tb_fabric_x8:pza_tb:dv/pza_tb.f
tb_fabric_x8_ARGS := +test=tb_fabric +lane_mode=1

TESTS += tb_fabric_x16:pza_tb:dv/pza_tb.f
tb_fabric_x16_ARGS := +test=tb_fabric +lane_mode=0

TESTS += tb_fabric_trained_x16:pza_tb:dv/pza_tb.f
tb_fabric_trained_x16_ARGS := +test=tb_fabric +lane_mode=0 +trained_widths

TESTS += tb_fabric_trained_x4:pza_tb:dv/pza_tb.f
tb_fabric_trained_x4_ARGS := +test=tb_fabric +lane_mode=2 +trained_widths

TESTS += tb_fabric_rate_x16:pza_tb:dv/pza_tb.f
tb_fabric_rate_x16_ARGS := +test=tb_fabric +lane_mode=0 +lower_rate

TESTS += tb_fabric_rate_x8:pza_tb:dv/pza_tb.f
tb_fabric_rate_x8_ARGS := +test=tb_fabric +lane_mode=1 +lower_rate

TESTS += tb_fabric_rate_x4:pza_tb:dv/pza_tb.f
tb_fabric_rate_x4_ARGS := +test=tb_fabric +lane_mode=2 +lower_rate

TESTS += tb_config:pza_tb:dv/pza_tb.f
tb_config_ARGS := +test=tb_config +lane_mode=0

TESTS += tb_cover_replay:pza_tb:dv/pza_tb.f
tb_cover_replay_ARGS := +test=tb_cover_replay +lane_mode=0 +max_cycles=1000000

TESTS += tb_replay_rollover_x16:pza_tb:dv/pza_tb.f
tb_replay_rollover_x16_ARGS := +test=tb_replay_rollover +lane_mode=0 +replay_port=1

TESTS += tb_replay_rollover_x4:pza_tb:dv/pza_tb.f
tb_replay_rollover_x4_ARGS := +test=tb_replay_rollover +lane_mode=2 +replay_port=5 +replay_writes=128

TESTS += tb_cover_tracker:pza_tb:dv/pza_tb.f
tb_cover_tracker_ARGS := +test=tb_cover_tracker +lane_mode=0

TESTS += tb_cover_port_down:pza_tb:dv/pza_tb.f
tb_cover_port_down_ARGS := +test=tb_cover_port_down +lane_mode=2

TESTS += tb_cover_forwarding:pza_tb:dv/pza_tb.f
tb_cover_forwarding_ARGS := +test=tb_cover_forwarding +lane_mode=1

TESTS += tb_broadcast_data_x4:pza_tb:dv/pza_tb.f
tb_broadcast_data_x4_ARGS := +test=tb_broadcast_data +lane_mode=2

TESTS += tb_broadcast_data_x16:pza_tb:dv/pza_tb.f
tb_broadcast_data_x16_ARGS := +test=tb_broadcast_data +lane_mode=0

TESTS += tb_port_down_drain:pza_tb:dv/pza_tb.f
tb_port_down_drain_ARGS := +test=tb_port_down_drain +lane_mode=0

TESTS += tb_port_down_drain_granule:pza_tb:dv/pza_tb.f
tb_port_down_drain_granule_ARGS := +test=tb_port_down_drain +lane_mode=0 +granule_offset

TESTS += tb_port_down_drain_x4:pza_tb:dv/pza_tb.f
tb_port_down_drain_x4_ARGS := +test=tb_port_down_drain +lane_mode=2 +granule_offset +measure_cycles=4000

TESTS += tb_rate_128:pza_tb:dv/pza_tb.f
tb_rate_128_ARGS := +test=tb_rate_128 +lane_mode=0

TESTS += tb_corner_errors:pza_tb:dv/pza_tb.f
tb_corner_errors_ARGS := +test=tb_corner_errors +lane_mode=0

TESTS += tb_corner_intx:pza_tb:dv/pza_tb.f
tb_corner_intx_ARGS := +test=tb_corner_intx +lane_mode=0

TESTS += tb_corner_routing:pza_tb:dv/pza_tb.f
tb_corner_routing_ARGS := +test=tb_corner_routing +lane_mode=0

TESTS += tb_corner_ordering:pza_tb:dv/pza_tb.f
tb_corner_ordering_ARGS := +test=tb_corner_ordering +lane_mode=0

TESTS += tb_corner_bus_reset:pza_tb:dv/pza_tb.f
tb_corner_bus_reset_ARGS := +test=tb_corner_bus_reset +lane_mode=0

TESTS += tb_broadcast_release:pza_tb:dv/pza_tb.f
tb_broadcast_release_ARGS := +test=tb_broadcast_release +lane_mode=2
TESTS += tb_d3hot_entry:pza_tb:dv/pza_tb.f
tb_d3hot_entry_ARGS := +test=tb_d3hot_entry +lane_mode=0
TESTS += tb_transmit_packing_x16:pza_tb:dv/pza_tb.f
tb_transmit_packing_x16_ARGS := +test=tb_transmit_packing +lane_mode=0

TESTS += tb_transmit_packing_x8:pza_tb:dv/pza_tb.f
tb_transmit_packing_x8_ARGS := +test=tb_transmit_packing +lane_mode=1

TESTS += tb_transmit_packing_x4:pza_tb:dv/pza_tb.f
tb_transmit_packing_x4_ARGS := +test=tb_transmit_packing +lane_mode=2

TESTS += tb_transmit_packing_132_x16:pza_tb:dv/pza_tb.f
tb_transmit_packing_132_x16_ARGS := +test=tb_transmit_packing +lane_mode=0 +packing_dws=33

TESTS += tb_transmit_packing_132_x8:pza_tb:dv/pza_tb.f
tb_transmit_packing_132_x8_ARGS := +test=tb_transmit_packing +lane_mode=1 +packing_dws=33

TESTS += tb_transmit_packing_132_x4:pza_tb:dv/pza_tb.f
tb_transmit_packing_132_x4_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_dws=33

TESTS += tb_transmit_packing_sizes_x16:pza_tb:dv/pza_tb.f
tb_transmit_packing_sizes_x16_ARGS := +test=tb_transmit_packing +lane_mode=0 +packing_sweep

TESTS += tb_transmit_packing_sizes_x8:pza_tb:dv/pza_tb.f
tb_transmit_packing_sizes_x8_ARGS := +test=tb_transmit_packing +lane_mode=1 +packing_sweep

TESTS += tb_transmit_packing_sizes_x4_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_sizes_x4_stored_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_sweep \
  +packing_modes=stored

TESTS += tb_transmit_packing_sizes_x4_streamed:pza_tb:dv/pza_tb.f
tb_transmit_packing_sizes_x4_streamed_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_sweep \
  +packing_modes=streamed

# Every payload from 4 to 512 bytes, one egress and one case per test
TESTS += tb_transmit_packing_every_x16_port1_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x16_port1_stored_ARGS := +test=tb_transmit_packing +lane_mode=0 +packing_every \
  +packing_port=1 +packing_modes=stored

TESTS += tb_transmit_packing_every_x16_port0_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x16_port0_stored_ARGS := +test=tb_transmit_packing +lane_mode=0 +packing_every \
  +packing_port=0 +packing_modes=stored

TESTS += tb_transmit_packing_every_x8_port1_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x8_port1_stored_ARGS := +test=tb_transmit_packing +lane_mode=1 +packing_every \
  +packing_port=1 +packing_modes=stored

TESTS += tb_transmit_packing_every_x8_port1_streamed:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x8_port1_streamed_ARGS := +test=tb_transmit_packing +lane_mode=1 +packing_every \
  +packing_port=1 +packing_modes=streamed

TESTS += tb_transmit_packing_every_x8_port3_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x8_port3_stored_ARGS := +test=tb_transmit_packing +lane_mode=1 +packing_every \
  +packing_port=3 +packing_modes=stored

TESTS += tb_transmit_packing_every_x8_port3_streamed:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x8_port3_streamed_ARGS := +test=tb_transmit_packing +lane_mode=1 +packing_every \
  +packing_port=3 +packing_modes=streamed

TESTS += tb_transmit_packing_every_x4_port1_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x4_port1_stored_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_every \
  +packing_port=1 +packing_modes=stored

TESTS += tb_transmit_packing_every_x4_port1_streamed:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x4_port1_streamed_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_every \
  +packing_port=1 +packing_modes=streamed

TESTS += tb_transmit_packing_every_x4_port5_stored:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x4_port5_stored_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_every \
  +packing_port=5 +packing_modes=stored

TESTS += tb_transmit_packing_every_x4_port5_streamed:pza_tb:dv/pza_tb.f
tb_transmit_packing_every_x4_port5_streamed_ARGS := +test=tb_transmit_packing +lane_mode=2 +packing_every \
  +packing_port=5 +packing_modes=streamed

TESTS += tb_transmit_mixed_x16:pza_tb:dv/pza_tb.f
tb_transmit_mixed_x16_ARGS := +test=tb_transmit_mixed +lane_mode=0 +mixed_ports=12

TESTS += tb_transmit_mixed_x8:pza_tb:dv/pza_tb.f
tb_transmit_mixed_x8_ARGS := +test=tb_transmit_mixed +lane_mode=1 +mixed_ports=13

TESTS += tb_transmit_mixed_x4:pza_tb:dv/pza_tb.f
tb_transmit_mixed_x4_ARGS := +test=tb_transmit_mixed +lane_mode=2 +mixed_ports=15

TESTS += tb_transmit_local:pza_tb:dv/pza_tb.f
tb_transmit_local_ARGS := +test=tb_transmit_local +lane_mode=0

TESTS += tb_digest_credits:pza_tb:dv/pza_tb.f
tb_digest_credits_ARGS := +test=tb_digest_credits +lane_mode=1

TESTS += tb_digest_overflow_x4:pza_tb:dv/pza_tb.f
tb_digest_overflow_x4_ARGS := +test=tb_digest_overflow +lane_mode=2 +scaled_fc

TESTS += tb_digest_overflow_x8:pza_tb:dv/pza_tb.f
tb_digest_overflow_x8_ARGS := +test=tb_digest_overflow +lane_mode=1 +scaled_fc

TESTS += tb_digest_overflow_x16:pza_tb:dv/pza_tb.f
tb_digest_overflow_x16_ARGS := +test=tb_digest_overflow +lane_mode=0 +scaled_fc

TESTS += tb_digest_overflow_x8_unscaled:pza_tb:dv/pza_tb.f
tb_digest_overflow_x8_unscaled_ARGS := +test=tb_digest_overflow +lane_mode=1

TESTS += tb_intx_short_credits:pza_tb:dv/pza_tb.f
tb_intx_short_credits_ARGS := +test=tb_intx_short_credits +lane_mode=2 +root_posted_headers=2

TESTS += tb_intx_one_header:pza_tb:dv/pza_tb.f
tb_intx_one_header_ARGS := +test=tb_intx_short_credits +lane_mode=2 +root_posted_headers=1

TESTS += tb_route_claims:pza_tb:dv/pza_tb.f
tb_route_claims_ARGS := +test=tb_route_claims +lane_mode=0

TESTS += tb_header_rules:pza_tb:dv/pza_tb.f
tb_header_rules_ARGS := +test=tb_header_rules +lane_mode=0

TESTS += tb_release_early:pza_tb:dv/pza_tb.f
tb_release_early_ARGS := +test=tb_release_early +lane_mode=0

TESTS += tb_lost_read_byte_count:pza_tb:dv/pza_tb.f
tb_lost_read_byte_count_ARGS := +test=tb_lost_read_byte_count +lane_mode=0

TESTS += tb_receive_cut_x16:pza_tb:dv/pza_tb.f
tb_receive_cut_x16_ARGS := +test=tb_receive_cut_x16 +lane_mode=0

TESTS += tb_receive_cut_x8:pza_tb:dv/pza_tb.f
tb_receive_cut_x8_ARGS := +test=tb_receive_cut_x8 +lane_mode=1

TESTS += tb_receive_cut_x4:pza_tb:dv/pza_tb.f
tb_receive_cut_x4_ARGS := +test=tb_receive_cut_x4 +lane_mode=2
