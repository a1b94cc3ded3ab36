# Unit test of the configuration unit

TESTS += pza_cfg_tb:pza_cfg_tb:dv/unit/cfg/pza_cfg_tb.f
