rtl/pza_pkg.sv
rtl/cfg/pza_cfg_pkg.sv
rtl/lib/pza_rr_arb.sv
rtl/cfg/pza_cfg_reg.sv
rtl/cfg/pza_cfg_header.sv
rtl/cfg/pza_cfg_capability.sv
rtl/cfg/pza_cfg_aer.sv
rtl/cfg/pza_cfg_bridge.sv
rtl/cfg/pza_cfg_request.sv
rtl/cfg/pza_cfg_upstream.sv
rtl/cfg/pza_cfg_message.sv
rtl/cfg/pza_cfg.sv
