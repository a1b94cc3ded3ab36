rtl/ingress/pza_ingress_checker.sv
rtl/ingress/pza_ingress_free_list_checker.sv
rtl/ingress/pza_ingress_store_checker.sv
rtl/ingress/pza_ingress_store_payload_checker.sv
rtl/ingress/pza_ingress_check_checker.sv
rtl/ingress/pza_ingress_reader_checker.sv
rtl/ingress/pza_ingress_reader_release_checker.sv
rtl/ingress/pza_ingress_reader_fetch_checker.sv
rtl/ingress/pza_ingress_reader_take_checker.sv
rtl/ingress/pza_ingress_reader_output_checker.sv
rtl/ingress/pza_ingress_credit_checker.sv
rtl/ingress/pza_ingress_record_fifo_checker.sv
