rtl/egress/pza_egress_pkg.sv
rtl/egress/pza_egress_credit.sv
rtl/egress/pza_egress_local.sv
rtl/egress/pza_egress_intx.sv
rtl/egress/pza_egress_tx.sv
rtl/egress/pza_egress.sv
