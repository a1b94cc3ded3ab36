rtl/hotplug/pza_hotplug_tracker_checker.sv
rtl/hotplug/pza_hotplug_checker.sv
