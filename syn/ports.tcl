# Port timing of one synthesized unit

set reports $::env(REPORTS_DIR)
file delete $reports/sta_ports.rpt
set period [get_property [get_clocks clk] period]
set started [clock seconds]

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

# Leave out input bits that drive nothing. Such a pin has no required time,
# and its slack would be reported as the negative of its arrival.
proc loaded {port} {
  set net [get_nets -quiet [get_full_name $port]]
  if {[llength $net] == 0 || [llength [get_pins -quiet -of_objects $net]] > 0} {
    return 1
  }
  return [expr {[llength [get_ports -quiet -of_objects $net]] > 1}]
}
set core_inputs {}
foreach port [all_inputs -no_clocks] {
  if {![string match apb_* [get_full_name $port]] && [get_full_name $port] != "presetn"
      && [loaded $port]} {
    lappend core_inputs $port
  }
}
set core_outputs {}
foreach port [all_outputs] {
  if {![string match apb_* [get_full_name $port]]} {
    lappend core_outputs $port
  }
}
set input_buses [group_buses $core_inputs]
set output_buses [group_buses $core_outputs]

# Launch every input bus from a virtual clock of its own, so that one timing
# update gives each output the arrival from every input bus and, under clk,
# from registers alone. Path searches restricted with -from would each retime
# the whole unit, once per bus and corner, which took hours on the large units.
# A wide bus is split over several clocks of part_bits bits each, because
# OpenSTA seeds the input delays of one clock in time that grows with the
# square of their count.
set_clock_latency 0 [get_clocks clk]
set bus_clocks {}
set index 0
set chunk_bits [expr {[llength $core_inputs] + 1}]
if {[info exists ::part_bits] && $::part_bits > 0} {
  set chunk_bits $::part_bits
}
dict for {bus ports} $input_buses {
  for {set first 0} {$first < [llength $ports]} {incr first $chunk_bits} {
    set clock port_bus_$index
    create_clock -name $clock -period $period
    dict set bus_clocks $clock $bus
    set_input_delay -clock $clock 0 [lrange $ports $first [expr {$first + $chunk_bits - 1}]]
    incr index
  }
}
set_output_delay -clock clk 0 $core_outputs

# Keep the input buses apart from pclk, as clk is
if {[llength [get_clocks -quiet pclk]] > 0} {
  set_clock_groups -asynchronous -name port_buses \
    -group [concat [get_clocks clk] [get_clocks port_bus_*]] -group [get_clocks pclk]
}
puts "ports: [dict size $input_buses] input and [dict size $output_buses] output buses,\
  [llength $core_inputs] and [llength $core_outputs] bits, $index input clocks"

# Read the min:max pairs of one pin report, by launching clock, in ps
proc clock_pairs {kind pin corner} {
  sta::redirect_string_begin
  if {$kind == "slack"} {
    report_slack -scene $corner -digits 3 $pin
  } else {
    report_arrival -scene $corner -digits 3 $pin
  }
  set text [sta::redirect_string_end]
  set pairs [dict create]
  foreach line [split $text "\n"] {
    if {[string trim $line] == ""} {
      continue
    }
    if {![regexp {^\((\S+) [\^v]\)\s+r\s+(\S+):(\S+)\s+f\s+(\S+):(\S+)$} [string trim $line] \
            -> clock rise_min rise_max fall_min fall_max]} {
      error "ports: unparsed $kind line '$line' of [get_full_name $pin]"
    }
    set low none
    set high none
    # The worse of rise and fall is the lower slack but the later arrival
    foreach {min max} [list $rise_min $rise_max $fall_min $fall_max] {
      set low [lowest $low [finite $min]]
      if {$kind == "slack"} {
        set high [lowest $high [finite $max]]
      } else {
        set high [highest $high [finite $max]]
      }
    }
    if {[dict exists $pairs $clock]} {
      lassign [dict get $pairs $clock] old_low old_high
      set low [lowest $old_low $low]
      if {$kind == "slack"} {
        set high [lowest $old_high $high]
      } else {
        set high [highest $old_high $high]
      }
    }
    dict set pairs $clock [list $low $high]
  }
  return $pairs
}
source [file join [file dirname [file normalize [info script]]] bounds.tcl]

# Write one line per bus, corner and fact, in ps. Every port is timed with no
# delay outside the unit, so an input's slack and an output's latest arrival
# also cover the straight paths, which the through lines give pair by pair.
# The earliest arrival is taken from registers only, because a straight path
# starts at 0 ps and would hide the clock-to-output time that protects hold.
#   input <bus> <corner> <setup slack> <hold slack>
#   output <bus> <corner> <latest arrival> <earliest arrival>
#   through <input bus> <output bus> <corner> <longest delay> <shortest delay>
set report [open $reports/sta_ports.rpt.part w]
puts $report "design $::env(DESIGN_NAME)"
puts $report "period $period"
foreach corner $::env(CORNERS) {
  puts "ports: $::env(DESIGN_NAME) at $corner, [expr {[clock seconds] - $started}] s"

  # Take the worst slack of each input bus from its pins
  dict for {bus ports} $input_buses {
    set setup none
    set hold none
    foreach port $ports {
      dict for {clock pair} [clock_pairs slack $port $corner] {
        set hold [lowest $hold [lindex $pair 0]]
        set setup [lowest $setup [lindex $pair 1]]
      }
    }
    puts $report "input $bus $corner [ps $setup] [ps $hold]"
  }

  # Split each output arrival into registers (clk) and input buses
  set longest [dict create]
  set shortest [dict create]
  dict for {bus ports} $output_buses {
    set latest none
    set earliest none
    foreach port $ports {
      dict for {clock pair} [clock_pairs arrival $port $corner] {
        lassign $pair low high
        set latest [highest $latest $high]
        if {$clock == "clk"} {
          set earliest [lowest $earliest $low]
        } elseif {[dict exists $bus_clocks $clock]} {
          set pair_key [list [dict get $bus_clocks $clock] $bus]
          set old_high none
          set old_low none
          if {[dict exists $longest $pair_key]} {
            set old_high [dict get $longest $pair_key]
            set old_low [dict get $shortest $pair_key]
          }
          dict set longest $pair_key [highest $old_high $high]
          dict set shortest $pair_key [lowest $old_low $low]
        } else {
          error "ports: output $bus has an arrival from clock $clock"
        }
      }
    }
    puts $report "output $bus $corner [ps $latest] [ps $earliest]"
  }
  dict for {pair_key high} $longest {
    puts $report "through [lindex $pair_key 0] [lindex $pair_key 1] $corner [ps $high]\
      [ps [dict get $shortest $pair_key]]"
  }
}
puts $report "end"
close $report
file rename -force $reports/sta_ports.rpt.part $reports/sta_ports.rpt
puts "ports: written in [expr {[clock seconds] - $started}] s"
