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
