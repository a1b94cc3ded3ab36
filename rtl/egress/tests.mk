# Unit test of the egress transaction layer

TESTS += egress_unit:pza_egress_tb:dv/unit/egress/pza_egress_tb.f
