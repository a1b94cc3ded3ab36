# Piacenza-PCIeSW timing constraints

# Clock periods in picoseconds, 533 MHz on both clocks
set clk_period 1876
set pclk_period 1876

# Split every block port evenly between this block and its neighbor, so
# that blocks that meet timing alone also meet it when joined.
set port_share 0.5
set port_hold 0
set port_driver BUFx2_ASAP7_75t_R
set port_load 3.9

# Create the clocks present on this block
create_clock -name clk -period $clk_period [get_ports clk]
set apb_present [expr {[llength [get_ports -quiet pclk]] > 0}]
if {$apb_present} {
  create_clock -name pclk -period $pclk_period [get_ports pclk]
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

# Constrain the core ports
set_input_delay -clock clk -max [expr {$port_share * $clk_period}] $core_inputs
set_input_delay -clock clk -min $port_hold $core_inputs
set_output_delay -clock clk -max [expr {$port_share * $clk_period}] $core_outputs
set_output_delay -clock clk -min $port_hold $core_outputs

# Constrain the APB ports
if {$apb_present} {
  set_input_delay -clock pclk -max [expr {$port_share * $pclk_period}] $apb_inputs
  set_input_delay -clock pclk -min $port_hold $apb_inputs
  if {[llength $apb_outputs] > 0} {
    set_output_delay -clock pclk -max [expr {$port_share * $pclk_period}] $apb_outputs
    set_output_delay -clock pclk -min $port_hold $apb_outputs
  }
}

# Model the neighbor's driver and load
set_driving_cell -lib_cell $port_driver -pin Y [all_inputs -no_clocks]
set_load $port_load [all_outputs]

# The APB bridge crosses into clk only through a request and acknowledge
# handshake with two-flop synchronizers, and the request and response fields
# are held stable while it runs, so no path between pclk and clk is timed.
if {$apb_present} {
  set_clock_groups -asynchronous -group [get_clocks clk] -group [get_clocks pclk]
}

# The lane strap is static after reset, because it is sampled once when the
# core reset is released. Every path from the strap port and from the
# strap register is false.
set strap_sources [concat [get_ports -quiet strap_lane_mode*] \
  [get_cells -quiet -hierarchical strap_lane_mode_q*]]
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
