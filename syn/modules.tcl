# Boundary timing of the modules of one unit

source $::env(SCRIPTS_DIR)/load.tcl
set started [clock seconds]
proc progress {step} {
  puts "modules: $step, [expr {[clock seconds] - $::started}] s"
}

# Link the netlist with its modules kept, against the unit's own budget rows
load_design 1_2_yosys.v 1_2_yosys.sdc
set design $::env(DESIGN_NAME)
set reports $::env(REPORTS_DIR)
file delete $reports/sta_modules.rpt
progress "linked $design with its hierarchy"

# Read the min:max pairs of one pin report that are timed from clk, in ps.
# Arrivals and needs from another clock are counted and left out.
set other_clock_bits 0
proc clk_pair {kind pin corner} {
  sta::redirect_string_begin
  report_$kind -scene $corner -digits 3 $pin
  set text [sta::redirect_string_end]
  set low none
  set high none
  foreach line [split $text "\n"] {
    set line [string trim $line]
    if {$line == ""} {
      continue
    }
    if {![regexp {^\((\S+) [\^v]\)\s+r\s+(\S+):(\S+)\s+f\s+(\S+):(\S+)$} $line \
            -> clock rise_min rise_max fall_min fall_max]} {
      error "modules: unparsed $kind line '$line' of [get_full_name $pin]"
    }
    if {$clock != "clk"} {
      incr ::other_clock_bits
      continue
    }
    # Take the earlier arrival or later need for hold and the later arrival
    # or earlier need for setup
    foreach {min max} [list $rise_min $rise_max $fall_min $fall_max] {
      if {$kind == "arrival"} {
        set low [lowest $low [finite $min]]
        set high [highest $high [finite $max]]
      } else {
        set low [highest $low [finite $min]]
        set high [lowest $high [finite $max]]
      }
    }
  }
  return [list $low $high]
}
source [file join [file dirname [file normalize [info script]]] bounds.tcl]
proc plain {name} {
  return [string map {\\ {}} $name]
}

# Record the unit's own rows, so that the table can tell a stale run
set report [open $reports/sta_modules.rpt.part w]
puts $report "design $design"
puts $report "slot $::budget_slot"
puts $report "period $::clk_period"
puts $report "insertion $::clock_insertion"
if {[file exists $::budget_file]} {
  set table [open $::budget_file r]
  while {[gets $table line] >= 0} {
    if {[lindex $line 0] == "launch"
        || ([llength $line] == 8 && [lindex $line 0] == $design
            && [lindex $line 1] == $::budget_slot)} {
      puts $report "row $line"
    }
  }
  close $table
}

# Find the kept modules, at every depth
set instances [get_cells -hierarchical -filter "is_hierarchical == 1"]
if {[llength $instances] == 0} {
  error "modules: $design has no kept module, the netlist was linked flat"
}
progress "[llength $instances] module instances"

# Give the worst setup slack of the unit, to compare with its flat run
foreach corner $::env(CORNERS) {
  set worst none
  foreach end [find_timing_paths -path_delay max -corner $corner -sort_by_slack \
                 -group_path_count 1] {
    set worst [lowest $worst [expr {[$end slack] * 1e12}]]
  }
  puts $report "slack $corner [ps $worst]"
  progress "worst setup slack at $corner [ps $worst] ps"
}

foreach instance $instances {
  set path [plain [get_full_name $instance]]
  set inside "$path/"
  set width [string length $inside]
  puts $report "instance $path [plain [get_property $instance ref_name]]"

  # Take each input bit at its driver and each output bit at its loads
  # outside the module
  set facts [dict create]
  set name_length [string length [get_full_name $instance]]
  foreach pin [get_pins [get_full_name $instance]/*] {
    set port [plain [string range [get_full_name $pin] [expr {$name_length + 1}] end]]
    regsub {\[[0-9]+\]$} $port {} bus
    if {$bus == "clk" || $bus == "pclk"} {
      continue
    }
    set net [get_nets -quiet -of_objects $pin]
    if {[llength $net] == 0} {
      continue
    }
    set direction [get_property $pin direction]
    if {$direction == "input"} {
      set drivers [sta::net_driver_pins $net]
      set from_port [expr {[llength $drivers] == 1
                           && [llength [get_ports -quiet [get_full_name $drivers]]] == 1}]

      # Read a bit from a unit input at a load, because the driving cell of
      # the port adds its delay after the port pin
      set timing_pins $drivers
      if {$from_port} {
        set timing_pins [lrange [sta::net_load_pins $net] 0 0]
      }
      set timed 0
      foreach corner $::env(CORNERS) {
        set pair [list none none]
        foreach driver $timing_pins {
          lassign [clk_pair arrival $driver $corner] low high
          set pair [list [lowest [lindex $pair 0] $low] [highest [lindex $pair 1] $high]]
        }
        if {[lindex $pair 1] != "none"} {
          set timed 1
        }
        dict lappend facts [list input $bus $corner] $pair
      }

      # A bit driven straight from a unit input on a false path, such as the
      # core reset, keeps the delay that its unit port was given
      if {!$timed && $from_port} {
        regsub {\[[0-9]+\]$} [get_full_name [lindex $drivers 0]] {} unit_bus
        set latest [expr {[budget_of budget_max input,$unit_bus $::port_max]
                          + $::clock_insertion}]
        set earliest [expr {[budget_of budget_min input,$unit_bus $::port_hold]
                            + $::clock_insertion}]
        foreach corner $::env(CORNERS) {
          dict lappend facts [list input $bus $corner] [list $earliest $latest]
        }
      }
    } elseif {$direction == "output"} {
      foreach load [sta::net_load_pins $net] {
        if {[string equal -length $width $inside [plain [get_full_name $load]]]} {
          continue
        }
        foreach corner $::env(CORNERS) {
          dict lappend facts [list output $bus $corner] [clk_pair required $load $corner]
        }
      }
    }
  }

  # Write the worst bit of every bus, raw as timed, clock latency included
  #   input <instance> <bus> <corner> <latest arrival> <earliest arrival>
  #   output <instance> <bus> <corner> <setup need> <hold need>
  dict for {key pairs} $facts {
    lassign $key direction bus corner
    set first none
    set second none
    foreach pair $pairs {
      lassign $pair low high
      if {$direction == "input"} {
        set first [highest $first $high]
        set second [lowest $second $low]
      } else {
        set first [lowest $first $high]
        set second [highest $second $low]
      }
    }
    puts $report "$direction $path $bus $corner [ps $first] [ps $second]"
  }
}
progress "timed the ports of every module instance"

# Read the parameters of every instance from the sources, with the kept
# modules as blackboxes. A blackbox hides the modules inside it, so the
# innermost modules are read first and their parents in later passes.
proc base_of {module} {
  return [lindex [split $module $] 0]
}
set contains [dict create]
set remaining {}
foreach instance $instances {
  set base [base_of [plain [get_property $instance ref_name]]]
  if {[lsearch -exact $remaining $base] < 0} {
    lappend remaining $base
  }
  dict set contains $base {}
}
foreach outer $instances {
  set outer_path "[plain [get_full_name $outer]]/"
  set outer_base [base_of [plain [get_property $outer ref_name]]]
  foreach inner $instances {
    if {[string first $outer_path [plain [get_full_name $inner]]] == 0} {
      dict lappend contains $outer_base [base_of [plain [get_property $inner ref_name]]]
    }
  }
}
set slang_args [list -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions \
  --top $design]
foreach dir $::env(VERILOG_INCLUDE_DIRS) {
  lappend slang_args -I$dir
}
set read_macros ""
foreach library [env_var_or_empty ADDITIONAL_LIBS] {
  append read_macros "read_liberty -lib $library; "
  lappend slang_args --blackboxed-module [file rootname [file tail $library]]
}
lappend slang_args {*}[env_var_or_empty VERILOG_DEFINES] {*}$::env(VERILOG_FILES)
dict for {key value} [env_var_or_empty VERILOG_TOP_PARAMS] {
  lappend slang_args -G "$key=$value"
}
set pass 0
while {[llength $remaining] > 0} {
  set innermost {}
  foreach base $remaining {
    set inside_remaining 0
    foreach inner [dict get $contains $base] {
      if {$inner != $base && [lsearch -exact $remaining $inner] >= 0} {
        set inside_remaining 1
      }
    }
    if {!$inside_remaining} {
      lappend innermost $base
    }
  }
  if {[llength $innermost] == 0} {
    error "modules: the kept modules of $design contain each other"
  }
  incr pass
  set json $reports/sta_modules_$pass.json
  set arguments $slang_args
  foreach base $innermost {
    lappend arguments --blackboxed-module $base
  }
  exec $::env(YOSYS_EXE) -q -l $reports/sta_modules_$pass.log \
    -p "$read_macros read_slang $arguments; select t:pza_*; write_json -selected $json"
  puts $report "parameters [file tail $json] $innermost"
  progress "read the parameters of $innermost"
  set remaining [lmap base $remaining {
    expr {[lsearch -exact $innermost $base] < 0 ? $base : [continue]}
  }]
}
if {$other_clock_bits > 0} {
  puts "modules: $other_clock_bits pin reports from a clock other than clk left out"
}
puts $report "end"
close $report
file rename -force $reports/sta_modules.rpt.part $reports/sta_modules.rpt
progress "written $reports/sta_modules.rpt"
