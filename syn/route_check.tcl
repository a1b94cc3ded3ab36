# Routed block checks

source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set reports $::env(REPORTS_DIR)
set results $::env(RESULTS_DIR)
file delete $reports/route_summary.rpt
set summary [open $reports/route_summary.rpt.part w]

proc clock_of {end} {
  set clock [$end target_clk]
  if {$clock == "NULL"} {
    return none
  }
  return [get_name $clock]
}

proc slack_ps {end} {
  return [format %.1f [expr {[$end slack] * 1e12}]]
}

# Write one line per clock with its worst slack, then the paths themselves
proc put_slacks {summary check corner clocks ends} {
  foreach clock $clocks {
    set worst none
    foreach end $ends {
      if {[clock_of $end] == $clock} {
        set worst [slack_ps $end]
        break
      }
    }
    puts $summary "$check $corner $clock $worst"
  }
  foreach end $ends {
    set start [lindex [[$end path] pins] end]
    puts $summary [format "path %s %s %s %s %s %s" $check $corner [clock_of $end] \
      [slack_ps $end] [get_full_name $start] [get_full_name [$end pin]]]
  }
}

# Count cells and macros
set block [ord::get_db_block]
set instances [$block getInsts]
set macros 0
foreach instance $instances {
  if {[[$instance getMaster] isBlock]} {
    incr macros
  }
}
puts $summary "design $::env(DESIGN_NAME)"
puts $summary "cells [llength $instances]"
puts $summary "macros $macros"
set clocks {}
foreach clock [all_clocks] {
  lappend clocks [get_name $clock]
}
puts $summary "clocks $clocks"

# Find signal nets with two or more pins and no wire
set routable 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr routable
  if {[$net getWire] == "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $summary "nets $routable"
puts $summary "unrouted [llength $unrouted]"
foreach name [lrange $unrouted 0 19] {
  puts $summary "unrouted_net $name"
}
puts "route check: $routable routable nets, [llength $unrouted] without wires"

# Read the markers of a rule check report, one key per marker
proc read_markers {path} {
  set markers {}
  set kinds 0
  set kind none
  set sources {}
  set file [open $path]
  while {[gets $file line] >= 0} {
    if {[regexp {^violation type: (.*)$} $line -> kind]} {
      incr kinds
      set sources {}
    } elseif {[regexp {^\s*srcs: (.*)$} $line -> sources]} {
      set sources [lsort $sources]
    } elseif {[regexp {bbox = (.*) on Layer (\S+)} $line -> box layer]} {
      lappend markers [list $kind $sources $box $layer]
    } elseif {[string trim $line] != ""} {
      error "route check: unparsed line in $path: $line"
    }
  }
  close $file
  if {$kinds != [llength $markers]} {
    error "route check: $path has $kinds violations but [llength $markers] boxes"
  }
  return [lsort -unique $markers]
}

# Check the rules over the whole block as one tile. The checker splits the
# block into tiles of 7 by 7 gcells, and a tile loads only the shapes that
# reach a few nanometres past its edge, so it reports false spacing and
# end-of-line markers there (a via enclosure without the wire that joins it to
# the next via). One gcell over the die gives a single
# tile that sees every shape, and it needs far less memory than the batch of
# small tiles, which all stay loaded until the last one is checked.
set die [$block getDieArea]
set grid [$block getGCellGrid]
if {$grid == "NULL"} {
  error "route check: the routed layout has no gcell grid"
}
$grid resetGrid
$grid addGridPatternX [$die xMin] 1 [$die dx]
$grid addGridPatternY [$die yMin] 1 [$die dy]
if {[llength [$grid getGridX]] != 1 || [llength [$grid getGridY]] != 1} {
  error "route check: the gcell grid was not replaced by one gcell"
}
puts "route check: design rule check of the whole block in one tile"
set drc_start [clock seconds]
drt::check_drc -output_file $reports/route_drc.rpt
puts "route check: [llength [read_markers $reports/route_drc.rpt]] markers after\
  [expr {[clock seconds] - $drc_start}] s"
puts $summary "drc_report $reports/route_drc.rpt"

# Time the asynchronous reset pins
source [file join [file dirname [info script]] time_resets.tcl]
puts $summary "reset_pins [llength $reset_pins]"

# Extract parasitics from the routed wires
puts "route check: extracting parasitics"
set_propagated_clock [all_clocks]
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $results/5_route.spef
read_spef $results/5_route.spef

# Time setup, hold, recovery and removal at every corner, and register to
# register setup and hold on their own
foreach corner $::env(CORNERS) {
  puts "route check: timing at $corner"
  put_slacks $summary setup $corner $clocks [find_timing_paths -path_delay max -corner $corner \
    -sort_by_slack -group_path_count 10 -endpoint_path_count 1]
  put_slacks $summary hold $corner $clocks [find_timing_paths -path_delay min -corner $corner \
    -sort_by_slack -group_path_count 10 -endpoint_path_count 1]
  set registers [all_registers -edge_triggered]
  put_slacks $summary register_setup $corner $clocks [find_timing_paths -path_delay max \
    -corner $corner -from $registers -to $registers -sort_by_slack -group_path_count 1]
  put_slacks $summary register_hold $corner $clocks [find_timing_paths -path_delay min \
    -corner $corner -from $registers -to $registers -sort_by_slack -group_path_count 1]
  if {[llength $reset_pins] > 0} {
    put_slacks $summary recovery $corner $clocks [find_timing_paths -path_delay max \
      -corner $corner -to $reset_pins -sort_by_slack -group_path_count 1]
    put_slacks $summary removal $corner $clocks [find_timing_paths -path_delay min \
      -corner $corner -to $reset_pins -sort_by_slack -group_path_count 1]
  }
  report_checks -path_delay max -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 > $reports/route_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -group_path_count 10 -endpoint_path_count 1 \
    -fields {fanout cap slew} -digits 1 > $reports/route_hold_$corner.rpt
}

# Write the routed netlist for gate-level simulation
write_verilog $results/5_route.v -remove_cells [find_physical_only_masters]

puts $summary "end"
close $summary
file rename -force $reports/route_summary.rpt.part $reports/route_summary.rpt
