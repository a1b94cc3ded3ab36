# Unit tests of the hot-plug and containment unit

TESTS += hotplug_unit_x4:pza_hotplug_tb:dv/unit/hotplug/pza_hotplug_tb.f
hotplug_unit_x4_ARGS := +lane_mode=2

TESTS += hotplug_unit_x16:pza_hotplug_tb:dv/unit/hotplug/pza_hotplug_tb.f
hotplug_unit_x16_ARGS := +lane_mode=0
