# Port timing of one synthesized unit
#
# Sourced after load_design. Writes sta_ports.rpt into the reports folder, one
# line per port bus, corner and fact, in picoseconds:
#   input <bus> <corner> <setup slack> <hold slack>
#   output <bus> <corner> <latest arrival> <earliest arrival>
#   through <input bus> <output bus> <corner> <longest delay> <shortest delay>
# Every port is timed with no delay outside the unit, so an input's slack and
# an output's latest arrival also cover any path straight from input to
# output, which the through lines give again pair by pair. The earliest
# arrival is taken from registers only, because a path straight from an input
# would start at 0 ps and hide the clock-to-output time that protects hold.
# A bus with no timed path of a kind gets "none".

set reports $::env(REPORTS_DIR)
file delete $reports/sta_ports.rpt
set period [get_property [get_clocks clk] period]

# Group the bit ports by bus name
proc bus_of {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} name
  return $name
}
proc group_buses {ports} {
  set buses [dict create]
  foreach port $ports {
    dict lappend buses [bus_of $port] $port
  }
  return $buses
}

# Measure every core port from the ideal clock edge, with no delay outside and
# without the insertion delay that the constraints add to both sides
set_clock_latency 0 [get_clocks clk]
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![string match apb_* [get_full_name $port]] && [get_full_name $port] != "presetn"} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![string match apb_* [get_full_name $port]]} {
    lappend core_outputs $port
  }
}
set_input_delay -clock clk 0 $core_inputs
set_output_delay -clock clk 0 $core_outputs
set input_buses [group_buses $core_inputs]
set launch_pins [all_registers -edge_triggered -clock_pins]
set output_buses [group_buses $core_outputs]

# Pick the worst slack, or the latest or earliest arrival, of a path list
proc worst_slack {ends} {
  set worst none
  foreach end $ends {
    set slack [$end slack]
    if {$worst == "none" || $slack < $worst} {
      set worst $slack
    }
  }
  return $worst
}
proc extreme_arrival {ends kind} {
  set extreme none
  foreach end $ends {
    set arrival [$end data_arrival_time]
    if {$extreme == "none" || ($kind == "max" && $arrival > $extreme)
        || ($kind == "min" && $arrival < $extreme)} {
      set extreme $arrival
    }
  }
  return $extreme
}
proc ps {value} {
  if {$value == "none"} {
    return none
  }
  return [format %.1f [expr {$value * 1e12}]]
}

set report [open $reports/sta_ports.rpt.part w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "period $period"
foreach corner $::env(CORNERS) {
  puts "ports: $::env(DESIGN_NAME) at $corner"

  # Time each input bus forward and each output bus back
  dict for {bus ports} $input_buses {
    set setup [worst_slack [find_timing_paths -from $ports -path_delay max -corner $corner \
      -group_path_count 1 -endpoint_path_count 1]]
    set hold [worst_slack [find_timing_paths -from $ports -path_delay min -corner $corner \
      -group_path_count 1 -endpoint_path_count 1]]
    puts $report "input $bus $corner [ps $setup] [ps $hold]"
  }
  dict for {bus ports} $output_buses {
    set latest [extreme_arrival [find_timing_paths -to $ports -path_delay max -corner $corner \
      -group_path_count 1 -endpoint_path_count 1] max]
    set earliest [extreme_arrival [find_timing_paths -from $launch_pins -to $ports \
      -path_delay min -corner $corner -group_path_count 1 -endpoint_path_count 1] min]
    puts $report "output $bus $corner [ps $latest] [ps $earliest]"
  }

  # Collect the paths from an input straight to an output, per pair of buses
  set longest [dict create]
  set shortest [dict create]
  foreach end [find_timing_paths -from $core_inputs -to $core_outputs -path_delay max \
                 -corner $corner -group_path_count 100000 -endpoint_path_count 20 \
                 -unique_paths_to_endpoint] {
    set pair [list [bus_of [lindex [[$end path] pins] end]] [bus_of [$end pin]]]
    set arrival [$end data_arrival_time]
    if {![dict exists $longest $pair] || $arrival > [dict get $longest $pair]} {
      dict set longest $pair $arrival
    }
  }
  foreach end [find_timing_paths -from $core_inputs -to $core_outputs -path_delay min \
                 -corner $corner -group_path_count 100000 -endpoint_path_count 20 \
                 -unique_paths_to_endpoint] {
    set pair [list [bus_of [lindex [[$end path] pins] end]] [bus_of [$end pin]]]
    set arrival [$end data_arrival_time]
    if {![dict exists $shortest $pair] || $arrival < [dict get $shortest $pair]} {
      dict set shortest $pair $arrival
    }
  }
  dict for {pair arrival} $longest {
    set low none
    if {[dict exists $shortest $pair]} {
      set low [dict get $shortest $pair]
    }
    puts $report "through [lindex $pair 0] [lindex $pair 1] $corner [ps $arrival] [ps $low]"
  }
}
puts $report "end"
close $report
file rename -force $reports/sta_ports.rpt.part $reports/sta_ports.rpt
