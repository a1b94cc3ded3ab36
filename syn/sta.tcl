# Timing of one synthesized unit

source $::env(SCRIPTS_DIR)/load.tcl
set sta_started [clock seconds]
proc progress {step} {
  puts "sta: $step, [expr {[clock seconds] - $::sta_started}] s"
}

# Launch the core inputs from copies of clk, each for a part of the input bits.
# OpenSTA gives the seed arrival of every input delay a tag of its own, but the
# tags of one clock all hash alike, so seeding takes time that grows with the
# square of the input bits per clock. The copies have the period and waveform
# of clk, launch only input delays that include the network latency, and
# capture nothing, so every slack stays as it is under clk. A unit with a
# second clock keeps its inputs on clk, because the exceptions between the
# clocks name clk. STA_PART_BITS=0 keeps every input on clk.
set part_bits 2000
if {[info exists ::env(STA_PART_BITS)]} {
  set part_bits $::env(STA_PART_BITS)
}
set part_of_pin [dict create]
set part_clocks [dict create]
rename ::sta::set_input_delay_cmd ::sta::set_input_delay_cmd_whole
proc ::sta::set_input_delay_cmd {pin rf clock clock_rf reference_pin source_latency
                                 network_latency min_max add delay} {
  if {$::part_bits > 0 && $clock != "NULL" && [get_name $clock] == "clk"
      && [llength [all_clocks]] == [dict size $::part_clocks] + 1} {
    if {!$network_latency || $reference_pin != "NULL"} {
      error "sta: input delay of [get_full_name $pin] needs the latency of clk itself"
    }
    set name [get_full_name $pin]
    if {![dict exists $::part_of_pin $name]} {
      dict set ::part_of_pin $name [expr {[dict size $::part_of_pin] / $::part_bits}]
    }
    set part [dict get $::part_of_pin $name]
    if {![dict exists $::part_clocks $part]} {
      set waveform {}
      foreach edge [$clock waveform] {
        lappend waveform [format %.3f [sta::time_sta_ui $edge]]
      }
      create_clock -name clk_part_$part -period [get_property $clock period] -waveform $waveform
      dict set ::part_clocks $part [get_clocks clk_part_$part]
    }
    set clock [dict get $::part_clocks $part]
  }
  ::sta::set_input_delay_cmd_whole $pin $rf $clock $clock_rf $reference_pin \
    $source_latency $network_latency $min_max $add $delay
}

set steps {summary ports}
if {[info exists ::env(STA_STEPS)]} {
  set steps $::env(STA_STEPS)
}
load_design 1_synth.odb 1_2_yosys.sdc
set reports $::env(REPORTS_DIR)
progress "loaded $::env(DESIGN_NAME), [dict size $part_of_pin] input bits on\
  [dict size $part_clocks] copies of clk"

# Name the clock and start point of a path end, in picoseconds
proc clock_of {end} {
  set clock [$end target_clk]
  if {$clock == "NULL"} {
    return none
  }
  return [get_name $clock]
}
proc path_line {corner end} {
  set start [lindex [[$end path] pins] end]
  return [format "path %s %s %.1f %s %s" $corner [clock_of $end] \
    [expr {[$end slack] * 1e12}] [get_full_name $start] [get_full_name [$end pin]]]
}
proc worst_by_clock {ends clock} {
  foreach end $ends {
    if {[clock_of $end] == $clock} {
      return [format %.1f [expr {[$end slack] * 1e12}]]
    }
  }
  return none
}

# Name the submodule of an instance or pin
proc submodule_of {name} {
  set name [string map {\\ {}} $name]
  set parts [split $name /]
  if {[llength $parts] < 2} {
    return (top)
  }
  return [lindex $parts 0]
}

# Write the summary of the timing against the budget table
proc write_summary {reports} {
  file delete $reports/sta_summary.rpt

  # Count cells and macros
  set instances [[ord::get_db_block] getInsts]
  set macros 0
  foreach instance $instances {
    if {[[$instance getMaster] isBlock]} {
      incr macros
    }
  }
  set summary [open $reports/sta_summary.rpt.part w]
  puts $summary "design $::env(DESIGN_NAME)"
  puts $summary "cells [llength $instances]"
  puts $summary "macros $macros"
  set clocks {}
  foreach clock [all_clocks] {
    if {![string match clk_part_* [get_name $clock]]} {
      lappend clocks [get_name $clock]
    }
  }
  puts $summary "clocks $clocks"

  # Count cells and find the worst register setup slack, in ps, under each submodule
  array set submodule_cells {}
  foreach instance $instances {
    set submodule [submodule_of [$instance getName]]
    if {![info exists submodule_cells($submodule)]} {
      set submodule_cells($submodule) 0
    }
    incr submodule_cells($submodule)
  }
  progress "counted [llength $instances] cells"
  array set submodule_slack {}
  foreach pin [all_registers -edge_triggered -data_pins] {
    set slack [get_property $pin slack_max]
    if {$slack == "INF" || $slack == ""} {
      continue
    }
    set submodule [submodule_of [file dirname [get_full_name $pin]]]
    if {![info exists submodule_slack($submodule)] || $slack < $submodule_slack($submodule)} {
      set submodule_slack($submodule) $slack
    }
  }
  foreach submodule [lsort [array names submodule_cells]] {
    set slack none
    if {[info exists submodule_slack($submodule)]} {
      set slack [format %.1f $submodule_slack($submodule)]
    }
    puts $summary "submodule $submodule $submodule_cells($submodule) $slack"
  }

  # List the worst setup paths per clock and corner. A search frees the path
  # ends of the one before it, so each list is used up before the next search.
  progress "found the worst slack of every submodule"
  foreach corner $::env(CORNERS) {
    progress "searching paths at $corner"
    set ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
      -group_path_count 20 -endpoint_path_count 1]
    foreach clock $clocks {
      puts $summary "slack $corner $clock [worst_by_clock $ends $clock]"
    }
    foreach end $ends {
      puts $summary [path_line $corner $end]
    }
    set ends [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
      -from [all_registers] -to [all_registers] -group_path_count 1]
    foreach clock $clocks {
      puts $summary "internal $corner $clock [worst_by_clock $ends $clock]"
    }
    set ends [find_timing_paths -path_delay min -corner $corner -sort_by_slack -group_path_count 1]
    foreach clock $clocks {
      puts $summary "hold $corner $clock [worst_by_clock $ends $clock]"
    }
    report_checks -path_delay max -corner $corner -group_path_count 10 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 > $reports/sta_paths_$corner.rpt
  }
  progress "writing the register to register paths"
  report_checks -path_delay max -corner WC -from [all_registers] -to [all_registers] \
    -group_path_count 10 -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 \
    > $reports/sta_reg2reg_WC.rpt
  progress "checking the constraints"
  check_setup -verbose > $reports/sta_check.rpt
  puts $summary "end"
  close $summary
  file rename -force $reports/sta_summary.rpt.part $reports/sta_summary.rpt
}

# Run the steps asked for
if {"summary" in $steps} {
  write_summary $reports
}
if {"ports" in $steps} {
  progress "timing the ports"
  source [file join [file dirname [file normalize [info script]]] ports.tcl]
}
progress "done"
