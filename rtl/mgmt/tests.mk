# Unit tests of the management register block

TESTS += mgmt_unit_x16:pza_mgmt_tb:dv/unit/mgmt/pza_mgmt_tb.f
mgmt_unit_x16_ARGS := +lane_mode=0

TESTS += mgmt_unit_x4:pza_mgmt_tb:dv/unit/mgmt/pza_mgmt_tb.f
mgmt_unit_x4_ARGS := +lane_mode=3

TESTS += mgmt_unit_fast_pclk:pza_mgmt_tb:dv/unit/mgmt/pza_mgmt_tb.f
mgmt_unit_fast_pclk_ARGS := +lane_mode=1 +pclk_half=2
