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

# Run the router's own rule check on the finished layout under three gcell
# grids. The check splits the block into tiles of 7 by 7 gcells and reports
# end-of-line and spacing markers on wires next to a tile edge that move when
# the tiles move, so a marker counts only when two of the three grids report
# it. The flow's own grid comes first and is put back afterwards.
set grid [$block getGCellGrid]
set grid_x [$grid getGridX]
set grid_y [$grid getGridY]
set step [expr {[lindex $grid_x 1] - [lindex $grid_x 0]}]
if {[lindex $grid_y 1] - [lindex $grid_y 0] != $step} {
  error "route check: gcell grid is not square"
}
set die [$block getDieArea]
set grid_steps [list $step [expr {round($step * 0.95)}] [expr {round($step * 1.05)}]]
set seen [dict create]
foreach grid_step $grid_steps {
  $grid resetGrid
  $grid addGridPatternX 0 [expr {[$die xMax] / $grid_step + 1}] $grid_step
  $grid addGridPatternY 0 [expr {[$die yMax] / $grid_step + 1}] $grid_step
  puts "route check: design rule check with a gcell step of $grid_step"
  drt::check_drc -output_file $reports/route_drc_grid$grid_step.rpt
  set markers [read_markers $reports/route_drc_grid$grid_step.rpt]
  puts "route check: [llength $markers] markers with a gcell step of $grid_step"
  foreach marker $markers {
    dict incr seen $marker
  }
}

# Restore the flow's grid
$grid resetGrid
$grid addGridPatternX [lindex $grid_x 0] [llength $grid_x] $step
$grid addGridPatternY [lindex $grid_y 0] [llength $grid_y] $step

# Keep the markers that two grids agree on
set confirmed [open $reports/route_drc.rpt w]
set count 0
dict for {marker grids} $seen {
  if {$grids < 2} {
    continue
  }
  lassign $marker kind sources box layer
  puts $confirmed "violation type: $kind"
  puts $confirmed "\tsrcs: $sources"
  puts $confirmed "\tbbox = $box on Layer $layer"
  incr count
}
close $confirmed
puts "route check: $count markers reported under two or more grids"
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
