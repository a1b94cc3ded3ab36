# Unit test of the crossbar

TESTS += xbar_unit:pza_xbar_tb:dv/unit/xbar/pza_xbar_tb.f
