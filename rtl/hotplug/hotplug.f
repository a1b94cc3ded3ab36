rtl/hotplug/pza_hotplug_pkg.sv
rtl/hotplug/pza_hotplug_pick.sv
rtl/hotplug/pza_hotplug_match.sv
rtl/hotplug/pza_hotplug_tracker.sv
rtl/hotplug/pza_hotplug_port.sv
rtl/hotplug/pza_hotplug.sv
