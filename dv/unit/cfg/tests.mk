# Configuration unit tests
TESTS += pza_cfg_tb:pza_cfg_tb:dv/unit/cfg/pza_cfg_tb.f
