# Piacenza-PCIeSW timing constraints

# Clock periods in picoseconds, 533 MHz on both clocks
set clk_period 1876
set pclk_period 1876

# Give a port with no budget half the cycle for setup and the fastest register
# launch of the budget table for hold. This holds for the APB ports, whose
# master is outside the switch, and for a module laid out alone that has no
# rows, because its unit was not timed with the module kept.
set port_share 0.5
set port_hold 0
set port_driver BUFx2_ASAP7_75t_R
set port_load 3.9

# Insertion delay of a unit's clock tree, as the unit layouts build it. Every
# neighbor of a port sits on a tree of the same depth, so the port delays carry
# it and are marked as including it. Before the clock tree the same latency is
# given to the ideal clocks, so the two cancel. Once the clocks are propagated
# the flow adds no latency at a port, and an input would otherwise reach the
# registers 150 ps before their clock, which hold repair cannot buffer away.
set clock_insertion 150

# Read the budgets of this unit or module and its slot. Setup is checked
# against the latest arrival at WC and hold against the earliest at BC,
# because one constraint set serves both corners. A module laid out alone
# takes its slot from the parameter that selects its port.
set budget_file [file join [file dirname [info script]] budget.txt]
if {[info exists ::env(SDC_FILE)]} {
  set budget_file [file join [file dirname $::env(SDC_FILE)] budget.txt]
}
set budget_slot -
if {[info exists ::env(VERILOG_TOP_PARAMS)]
    && [regexp {(?:SLOT|EGRESS|PORT)\s+(\d+)} $::env(VERILOG_TOP_PARAMS) -> slot_value]} {
  set budget_slot $slot_value
}
array set budget_max {}
array set budget_min {}
if {[file exists $budget_file]} {
  set budget_channel [open $budget_file r]
  while {[gets $budget_channel line] >= 0} {
    if {[lindex $line 0] == "launch" && [llength $line] == 5} {
      set port_hold [lindex $line 4]
      continue
    }
    if {[string match "#*" $line] || [llength $line] != 8} {
      continue
    }
    lassign $line design slot port direction max_wc min_wc max_bc min_bc
    if {$design == $::env(DESIGN_NAME) && $slot == $budget_slot} {
      set budget_max($direction,$port) $max_wc
      set budget_min($direction,$port) $min_bc
    }
  }
  close $budget_channel
}
set budget_ports [array size budget_max]
puts "pza.sdc: $budget_ports port budgets for $::env(DESIGN_NAME) slot $budget_slot,\
  $port_hold ps register launch"
if {$budget_ports == 0} {
  puts "pza.sdc: $::env(DESIGN_NAME) slot $budget_slot has no budget rows, so every core\
    port keeps the half-cycle split"
}

# Create the clocks present on this block
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_latency $clock_insertion [get_clocks clk]
set apb_present [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$apb_present} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
  set_clock_latency $clock_insertion [get_clocks pclk]
}

# Sort the ports by clock, APB on pclk and everything else on clk
set core_inputs {}
set apb_inputs {}
foreach port [all_inputs -no_clocks] {
  set name [get_property $port name]
  if {$apb_present && ([string match apb_* $name] || $name == "presetn")} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}
set core_outputs {}
set apb_outputs {}
foreach port [all_outputs] {
  if {$apb_present && [string match apb_* [get_property $port name]]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Constrain the core ports from their budgets, bus by bus
proc ports_by_bus {ports} {
  set buses [dict create]
  foreach port $ports {
    regsub {\[[0-9]+\]$} [get_property $port name] {} bus
    dict lappend buses $bus $port
  }
  return $buses
}
proc budget_of {table key fallback} {
  upvar #0 $table budget
  if {[info exists budget($key)] && $budget($key) != "none"} {
    return $budget($key)
  }
  return $fallback
}

# Shift a delay by the insertion delay, later for an input and earlier for an
# output, because both neighbors launch and capture that much after the edge
proc input_delay {clock kind value ports} {
  set_input_delay -clock $clock -$kind -network_latency_included \
    [expr {$value + $::clock_insertion}] $ports
}
proc output_delay {clock kind value ports} {
  set_output_delay -clock $clock -$kind -network_latency_included \
    [expr {$value - $::clock_insertion}] $ports
}
set port_max [expr {$port_share * $clk_period}]
dict for {bus ports} [ports_by_bus $core_inputs] {
  input_delay clk max [budget_of budget_max input,$bus $port_max] $ports
  input_delay clk min [budget_of budget_min input,$bus $port_hold] $ports
}

# An output without a budget keeps a hold need of 0 ps at the neighbor
dict for {bus ports} [ports_by_bus $core_outputs] {
  output_delay clk max [budget_of budget_max output,$bus $port_max] $ports
  output_delay clk min [budget_of budget_min output,$bus 0] $ports
}

# Constrain the APB ports
if {$apb_present} {
  set apb_max [expr {$port_share * $pclk_period}]
  input_delay pclk max $apb_max $apb_inputs
  input_delay pclk min $port_hold $apb_inputs
  if {[llength $apb_outputs] > 0} {
    output_delay pclk max $apb_max $apb_outputs
    output_delay pclk min 0 $apb_outputs
  }
}

# Model the neighbor's driver and load
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# Bound every path between pclk and clk to one period of the receiving clock.
# The APB bridge crosses only through a request and acknowledge handshake with
# two-flop synchronizers, and the receiving side takes the request or response
# fields at least two of its own cycles after they were launched, so this
# bound leaves a cycle of margin. The fields have no reset on the launching
# side, so neither reset alone can change them while they are taken. Hold is
# not checked between the clocks, because their phase is unknown.
if {$apb_present} {
  set_max_delay -ignore_clock_latency $clk_period -from [get_clocks pclk] -to [get_clocks clk]
  set_max_delay -ignore_clock_latency $pclk_period -from [get_clocks clk] -to [get_clocks pclk]
  set_false_path -hold -from [get_clocks pclk] -to [get_clocks clk]
  set_false_path -hold -from [get_clocks clk] -to [get_clocks pclk]
}

# The lane strap is static after reset, because it is sampled once when the
# core reset is released. Every path from the strap port and from the
# strap register is false, and so is every path from the active port mask,
# which the top level writes from the strap once and the configuration unit
# takes as an input, and from the lane width of the receive alignment, which
# the slice decodes from the strap register alone.
set strap_sources [concat [get_ports -quiet strap_lane_mode*] \
  [get_ports -quiet strap_lane_dw*] \
  [get_cells -quiet -hierarchical strap_lane_mode_q*] \
  [get_ports -quiet strap_active*] [get_cells -quiet -hierarchical slot_enable_q*]]
if {[llength $strap_sources] > 0} {
  set_false_path -from $strap_sources
}

# Time data pins only before placement. The reset nets stay unbuffered until
# placement builds their trees, so paths into asynchronous clear and preset
# pins are left out here.
set reset_pins [get_pins -quiet -hierarchical {*/RESETN */SETN}]
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

# The reset inputs also drive those pins, so their nets are just as unbuffered
# and every path from them is left out before placement as well.
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
