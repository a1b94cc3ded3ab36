# Link layer tests

TESTS += link_x16_basic:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_basic_ARGS := +test=basic +lane_mode=0

TESTS += link_x16_small:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_small_ARGS := +test=small +lane_mode=0

TESTS += link_x16_lcrc:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_lcrc_ARGS := +test=lcrc +lane_mode=0

TESTS += link_x16_dllp_drop:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_dllp_drop_ARGS := +test=dllp_drop +lane_mode=0

TESTS += link_x16_replay_timeout:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_replay_timeout_ARGS := +test=replay_timeout +lane_mode=0

TESTS += link_x16_ack_delay:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_ack_delay_ARGS := +test=ack_delay +lane_mode=0

TESTS += link_x16_nullify:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_nullify_ARGS := +test=nullify +lane_mode=0

TESTS += link_x16_duplicate:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_duplicate_ARGS := +test=duplicate +lane_mode=0

TESTS += link_x16_link_drop:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_link_drop_ARGS := +test=link_drop +lane_mode=0

TESTS += link_x16_initfc_scaled:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_initfc_scaled_ARGS := +test=initfc_scaled +lane_mode=0

TESTS += link_x16_initfc_infinite:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_initfc_infinite_ARGS := +test=initfc_infinite +lane_mode=0

TESTS += link_x16_seq_wrap:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_seq_wrap_ARGS := +test=seq_wrap +lane_mode=0

TESTS += link_slot1_x8_basic:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_basic_ARGS := +test=basic +lane_mode=1

TESTS += link_slot1_x8_small:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_small_ARGS := +test=small +lane_mode=1

TESTS += link_slot1_x8_lcrc:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_lcrc_ARGS := +test=lcrc +lane_mode=1

TESTS += link_slot1_x8_nullify:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_nullify_ARGS := +test=nullify +lane_mode=1

TESTS += link_slot1_x8_duplicate:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_duplicate_ARGS := +test=duplicate +lane_mode=1

TESTS += link_slot1_x8_link_drop:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_link_drop_ARGS := +test=link_drop +lane_mode=1

TESTS += link_slot1_x4_basic:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_basic_ARGS := +test=basic +lane_mode=2

TESTS += link_slot1_x4_small:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_small_ARGS := +test=small +lane_mode=2

TESTS += link_slot1_x4_lcrc:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_lcrc_ARGS := +test=lcrc +lane_mode=2

TESTS += link_slot1_x4_nullify:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_nullify_ARGS := +test=nullify +lane_mode=2

TESTS += link_slot1_x4_duplicate:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_duplicate_ARGS := +test=duplicate +lane_mode=2

TESTS += link_slot1_x4_link_drop:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_link_drop_ARGS := +test=link_drop +lane_mode=2

TESTS += link_slot3_x8_basic:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_basic_ARGS := +test=basic +lane_mode=1

TESTS += link_slot3_x8_small:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_small_ARGS := +test=small +lane_mode=1

TESTS += link_slot3_x8_lcrc:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_lcrc_ARGS := +test=lcrc +lane_mode=1

TESTS += link_slot3_x8_nullify:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_nullify_ARGS := +test=nullify +lane_mode=1

TESTS += link_slot3_x8_duplicate:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_duplicate_ARGS := +test=duplicate +lane_mode=1

TESTS += link_slot3_x8_link_drop:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_link_drop_ARGS := +test=link_drop +lane_mode=1

TESTS += link_slot3_x8_replay_timeout:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_replay_timeout_ARGS := +test=replay_timeout +lane_mode=1

TESTS += link_slot3_x8_seq_wrap:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_seq_wrap_ARGS := +test=seq_wrap +lane_mode=1

TESTS += link_slot3_x4_basic:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x4_basic_ARGS := +test=basic +lane_mode=2

TESTS += link_slot3_x4_small:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x4_small_ARGS := +test=small +lane_mode=2

TESTS += link_slot3_x4_lcrc:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x4_lcrc_ARGS := +test=lcrc +lane_mode=2

TESTS += link_slot3_x4_link_drop:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x4_link_drop_ARGS := +test=link_drop +lane_mode=2

TESTS += link_slot5_x4_basic:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_basic_ARGS := +test=basic +lane_mode=2

TESTS += link_slot5_x4_small:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_small_ARGS := +test=small +lane_mode=2

TESTS += link_slot5_x4_lcrc:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_lcrc_ARGS := +test=lcrc +lane_mode=2

TESTS += link_slot5_x4_nullify:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_nullify_ARGS := +test=nullify +lane_mode=2

TESTS += link_slot5_x4_duplicate:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_duplicate_ARGS := +test=duplicate +lane_mode=2

TESTS += link_slot5_x4_link_drop:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_link_drop_ARGS := +test=link_drop +lane_mode=2

TESTS += link_slot5_x4_replay_timeout:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_replay_timeout_ARGS := +test=replay_timeout +lane_mode=2

TESTS += link_slot5_x4_initfc_scaled:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_initfc_scaled_ARGS := +test=initfc_scaled +lane_mode=2

TESTS += link_x16_pm:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_pm_ARGS := +test=pm +lane_mode=0

TESTS += link_x16_fc_refresh:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_fc_refresh_ARGS := +test=fc_refresh +lane_mode=0

TESTS += link_x16_stream_error:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_stream_error_ARGS := +test=stream_error +lane_mode=0

TESTS += link_slot0_pm_upstream:pza_link_tb_slot0:dv/link/pza_link_tb.f
link_slot0_pm_upstream_ARGS := +test=pm_upstream +lane_mode=0

TESTS += link_slot0_basic:pza_link_tb_slot0:dv/link/pza_link_tb.f
link_slot0_basic_ARGS := +test=basic +lane_mode=2

TESTS += link_x16_packing:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_packing_ARGS := +test=packing +lane_mode=0

TESTS += link_slot3_x8_packing:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_packing_ARGS := +test=packing +lane_mode=1

TESTS += link_slot5_x4_packing:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_packing_ARGS := +test=packing +lane_mode=2

TESTS += link_x16_replay_rows:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_replay_rows_ARGS := +test=replay_rows +lane_mode=0

TESTS += link_x16_lone_duplicate:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_lone_duplicate_ARGS := +test=lone_duplicate +lane_mode=0

TESTS += link_x16_reset_link_up:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_reset_link_up_ARGS := +test=reset_link_up +lane_mode=0

TESTS += link_x16_ack_latency:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_ack_latency_ARGS := +test=ack_latency +lane_mode=0

TESTS += link_slot3_x8_ack_latency:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_ack_latency_ARGS := +test=ack_latency +lane_mode=1

TESTS += link_slot5_x4_ack_latency:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_ack_latency_ARGS := +test=ack_latency +lane_mode=2

TESTS += link_x16_first_tlp:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_first_tlp_ARGS := +test=first_tlp +lane_mode=0

TESTS += link_slot3_x8_first_tlp:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_first_tlp_ARGS := +test=first_tlp +lane_mode=1

TESTS += link_x16_first_tlp_bad_lcrc:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_first_tlp_bad_lcrc_ARGS := +test=first_tlp_bad_lcrc +lane_mode=0

TESTS += link_slot5_x4_first_tlp_bad_lcrc:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_first_tlp_bad_lcrc_ARGS := +test=first_tlp_bad_lcrc +lane_mode=2

TESTS += link_x16_ack_latency_loaded:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_ack_latency_loaded_ARGS := +test=ack_latency_loaded +lane_mode=0

TESTS += link_slot3_x8_ack_latency_loaded:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_ack_latency_loaded_ARGS := +test=ack_latency_loaded +lane_mode=1

TESTS += link_slot5_x4_ack_latency_loaded:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_ack_latency_loaded_ARGS := +test=ack_latency_loaded +lane_mode=2

TESTS += link_x16_replay_num:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_replay_num_ARGS := +test=replay_num +lane_mode=0

TESTS += link_slot5_x4_replay_num:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_replay_num_ARGS := +test=replay_num +lane_mode=2

TESTS += link_x16_error_counts:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_error_counts_ARGS := +test=error_counts +lane_mode=0

TESTS += link_x16_dllp_framing:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_dllp_framing_ARGS := +test=dllp_framing +lane_mode=0

TESTS += link_slot3_x8_ack_latency_x2_8gts:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_ack_latency_x2_8gts_ARGS := +test=ack_latency_loaded +lane_mode=1 +trained_lanes=2 +trained_rate=3

TESTS += link_slot3_x8_ack_latency_x2_32gts:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_ack_latency_x2_32gts_ARGS := +test=ack_latency_loaded +lane_mode=1 +trained_lanes=2 +trained_rate=5

TESTS += link_x16_ack_latency_8gts:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_ack_latency_8gts_ARGS := +test=ack_latency_loaded +lane_mode=0 +trained_lanes=16 +trained_rate=3
TESTS += link_x16_pm_exit:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_pm_exit_ARGS := +test=pm_exit +lane_mode=0

TESTS += link_slot5_x4_pm_exit:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_pm_exit_ARGS := +test=pm_exit +lane_mode=2

TESTS += link_x16_fc_update_error:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_fc_update_error_ARGS := +test=fc_update_error +lane_mode=0

TESTS += link_x16_fc_update_error_scaled:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_fc_update_error_scaled_ARGS := +test=fc_update_error_scaled +lane_mode=0

TESTS += link_x16_start_cut:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_start_cut_ARGS := +test=start_cut +lane_mode=0

TESTS += link_slot1_x8_start_cut:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_start_cut_ARGS := +test=start_cut +lane_mode=1

TESTS += link_slot1_x4_start_cut:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x4_start_cut_ARGS := +test=start_cut +lane_mode=2

TESTS += link_slot3_x8_start_cut:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_start_cut_ARGS := +test=start_cut +lane_mode=1

TESTS += link_slot3_x4_start_cut:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x4_start_cut_ARGS := +test=start_cut +lane_mode=2

TESTS += link_slot5_x4_start_cut:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_start_cut_ARGS := +test=start_cut +lane_mode=2

TESTS += link_x16_start_cut_x4:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_start_cut_x4_ARGS := +test=start_cut +lane_mode=0 +trained_lanes=4

TESTS += link_slot5_x4_start_cut_x1_8gts:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_start_cut_x1_8gts_ARGS := +test=start_cut +lane_mode=2 +trained_lanes=1 +trained_rate=3

TESTS += link_slot0_pack_close:pza_link_tb_slot0:dv/link/pza_link_tb.f
link_slot0_pack_close_ARGS := +test=pack_close +lane_mode=0

TESTS += link_slot1_x8_pack_close:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_slot1_x8_pack_close_ARGS := +test=pack_close +lane_mode=1

TESTS += link_slot3_x8_pack_close:pza_link_tb_slot3:dv/link/pza_link_tb.f
link_slot3_x8_pack_close_ARGS := +test=pack_close +lane_mode=1

TESTS += link_slot5_x4_pack_close:pza_link_tb_slot5:dv/link/pza_link_tb.f
link_slot5_x4_pack_close_ARGS := +test=pack_close +lane_mode=2

TESTS += link_x16_pack_close_16gts:pza_link_tb_slot1:dv/link/pza_link_tb.f
link_x16_pack_close_16gts_ARGS := +test=pack_close +lane_mode=0 +trained_lanes=16 +trained_rate=4
