# Unit test of the ingress transaction layer

TESTS += ingress_unit:pza_ingress_tb:dv/unit/ingress/pza_ingress_tb.f
TESTS += ingress_reader_rate:pza_ingress_tb:dv/unit/ingress/pza_ingress_tb.f
ingress_reader_rate_ARGS := +reader_rate
