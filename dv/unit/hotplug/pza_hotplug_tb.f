-f rtl/lib.f
-f rtl/lib/checkers.f
rtl/pza_pkg.sv
-f rtl/hotplug/hotplug.f
-f rtl/hotplug/checkers.f
dv/unit/hotplug/pza_hotplug_tb.sv
