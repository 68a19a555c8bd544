# Timing and area report of the synthesized or routed design

source $::env(SCRIPTS_DIR)/load.tcl

set stage $::env(TIMING_STAGE)
set report $::env(TIMING_REPORT)
set detail [file rootname $report]_paths.rpt
set corners {WC BC}
set path_count 5

# Load the synthesized netlist or the routed layout
if {$stage eq "final"} {
  load_design 6_final.odb 6_final.sdc
  read_spef $::env(RESULTS_DIR)/6_final.spef
  set_propagated_clock [all_clocks]
  set notes "Propagated clocks and extracted parasitics"
} else {
  load_design 1_synth.odb 1_synth.sdc

  # Time data pins only
  # The reset net is not buffered until placement, so its recovery and removal checks are left
  # to the placed design and the reset input is timed where it reaches data pins.
  set sta_recovery_removal_checks_enabled 0
  set notes "Ideal clocks and no wire load, recovery and removal not checked before placement"
}

# Name the unit of a pin by its first level of hierarchy
proc unit_of {pin} {
  if {[regexp {^(u_[^./]+)[./]} $pin match unit]} {
    return $unit
  }
  if {[string first / $pin] < 0} {
    return port
  }
  return top
}

set out [open $report w]
puts $out "Design [current_design], clock clk_i at [format %.0f [get_property [get_clocks clk_i] period]] ps,\
  $stage stage"
puts $out $notes

# Check the SDC of the run against the design
source [file join [file dirname [info script]] constraints.tcl]
set constraint_failures [check_constraints $out $::env(SDC_FILE) [file rootname $report]]
set failed_checks $constraint_failures

# List paths as slack, startpoint and endpoint
# Each search frees the paths of the one before, so their fields are copied at once.
# A group count applies to every path group, so the list is cut to the overall worst.
proc path_list {count args} {
  set paths {}
  foreach path [find_timing_paths {*}$args -group_path_count $count -endpoint_path_count 1 \
    -sort_by_slack] {
    lappend paths [list [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
  }
  return [lrange $paths 0 [expr {$count - 1}]]
}

# Print a path table
proc print_paths {out title paths} {
  puts $out ""
  puts $out "  $title"
  puts $out [format "  %9s  %-10s %-10s %s" "Slack/ps" "From unit" "To unit" "Startpoint -> endpoint"]
  foreach path $paths {
    lassign $path slack from to
    puts $out [format "  %9.1f  %-10s %-10s %s -> %s" $slack [unit_of $from] [unit_of $to] $from $to]
  }
}

# List failing hold endpoints by unit, and how many of them are macro pins
# Before clock tree synthesis a register that drives a macro pin straight has less clock-to-output
# delay than the macro's flat hold time, so these endpoints are counted apart.
proc print_hold_failures {out paths} {
  set by_unit {}
  foreach path $paths {
    lassign $path slack from to
    set unit [unit_of $to]
    set macro_pin [expr {[llength [get_cells -quiet -of_objects [get_pins -quiet $to] \
      -filter is_memory]] > 0}]
    dict incr by_unit $unit
    dict incr by_unit $unit,macro $macro_pin
    if {![dict exists $by_unit $unit,worst]} {
      dict set by_unit $unit,worst $slack
    }
  }
  puts $out ""
  puts $out [format "  Failing hold endpoints by unit, %d in all" [llength $paths]]
  foreach unit [lsort [lsearch -all -inline -not [dict keys $by_unit] *,*]] {
    puts $out [format "  %-10s %6d endpoints, %6d on macro pins, worst %8.1f ps" $unit \
      [dict get $by_unit $unit] [dict get $by_unit $unit,macro] [dict get $by_unit $unit,worst]]
  }
}

# Name a bus or register array by its pin or port name without bit indices
# A numbered cell or net keeps its number, because it has no name to group by.
proc bus_of {pin} {
  regsub {\$_[A-Za-z0-9_]+_/[A-Za-z0-9]+$} $pin {} pin
  regsub -all {\\} $pin {} pin
  regsub -all {\[[0-9]+\]} $pin {} pin
  return $pin
}

# List failing paths grouped by startpoint and endpoint bus, worst group first
proc print_path_groups {out title paths limit} {
  set counts {}
  set worst {}
  foreach path $paths {
    lassign $path slack from to
    set key "[bus_of $from] -> [bus_of $to]"
    dict incr counts $key
    if {![dict exists $worst $key]} {
      dict set worst $key $slack
    }
  }
  set keys [dict keys $counts]
  puts $out ""
  puts $out [format "  %s, %d groups, the worst %d listed" $title [llength $keys] \
    [expr {min($limit, [llength $keys])}]]
  foreach key [lrange $keys 0 [expr {$limit - 1}]] {
    puts $out [format "  %6d endpoints, worst %8.1f ps, %s" [dict get $counts $key] \
      [dict get $worst $key] $key]
  }
}

# Collect the register and macro pins for paths inside the design
set memories [get_cells -hierarchical -filter is_memory]
set launch_pins [concat [all_registers -clock_pins] \
  [get_pins -of_objects $memories -filter "direction == input && is_clock"]]
set capture_pins [concat [all_registers -data_pins] \
  [get_pins -of_objects $memories -filter "direction == input && !is_clock"]]

# Summarize every corner
foreach corner $corners {
  puts "timing: analysing corner $corner"

  # Stand in for the clock tree of a block before placement
  # One latency per corner on every register and macro clock pin times the ports as the budgets
  # do. A minimum and maximum latency would be taken as early and late within one corner.
  if {$stage ne "final" && [info exists ::env(TIMING_INSERTION_$corner)]} {
    set_clock_latency $::env(TIMING_INSERTION_$corner) $launch_pins
    puts "timing: $::env(TIMING_INSERTION_$corner) ps clock latency at corner $corner"
  }
  set failing [path_list 50000 -path_delay max -corner $corner -slack_max 0]
  set setup [path_list $path_count -path_delay max -corner $corner]
  set internal [path_list $path_count -path_delay max -corner $corner -from $launch_pins \
    -to $capture_pins]
  set hold [path_list 1 -path_delay min -corner $corner]
  set failing_hold [path_list 50000 -path_delay min -corner $corner -slack_max 0]
  if {[llength $setup] == 0 || [llength $internal] == 0 || [llength $hold] == 0} {
    error "no constrained path found at corner $corner"
  }
  set tns 0.0
  set by_unit {}
  foreach path $failing {
    set unit [unit_of [lindex $path 2]]
    set tns [expr {$tns + [lindex $path 0]}]
    dict incr by_unit $unit
    if {![dict exists $by_unit $unit,worst]} {
      dict set by_unit $unit,worst [lindex $path 0]
    }
  }
  set worst_setup [lindex $setup 0 0]
  set worst_hold [lindex $hold 0 0]

  puts $out ""
  puts $out "Corner $corner"
  if {$stage ne "final" && [info exists ::env(TIMING_INSERTION_$corner)]} {
    puts $out "  clock latency      $::env(TIMING_INSERTION_$corner) ps on every register and macro"
  }
  puts $out [format "  worst setup slack  %10.1f ps" $worst_setup]
  puts $out [format "  setup TNS          %10.1f ps over %d failing endpoints" $tns [llength $failing]]
  puts $out [format "  worst internal slack %8.1f ps" [lindex $internal 0 0]]
  puts $out [format "  worst hold slack   %10.1f ps" $worst_hold]
  print_paths $out "Worst setup paths, one per endpoint" $setup
  print_paths $out "Worst setup paths between registers and macros" $internal
  if {[llength $failing] > 0} {
    puts $out ""
    puts $out "  Failing endpoints by unit"
    foreach unit [lsort [lsearch -all -inline -not [dict keys $by_unit] *,worst]] {
      puts $out [format "  %-10s %6d endpoints, worst %8.1f ps" $unit [dict get $by_unit $unit] \
        [dict get $by_unit $unit,worst]]
    }
  }
  if {[llength $failing] > 0} {
    print_path_groups $out "Failing setup endpoints by start and end bus" $failing 12
  }
  if {[llength $failing_hold] > 0} {
    print_hold_failures $out $failing_hold
    print_path_groups $out "Failing hold endpoints by start and end bus" $failing_hold 12
  }
  puts "timing: $corner worst setup slack [format %.1f $worst_setup] ps"
  if {$worst_setup < 0 || $worst_hold < 0} {
    lappend failed_checks "negative slack at corner $corner"
  }
}

# Count cells, registers and macros by unit, without fill and tap cells
# The flattened netlist keeps unit names on registers and macros only.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]
set cells 0
set cell_area 0.0
array set registers {total 0}
array set macros {total 0}
array set macro_area {total 0.0}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [$master getType] eq "CORE_WELLTAP"} {
    continue
  }
  set size [expr {double([$master getWidth]) * [$master getHeight] / $micron / $micron}]
  set unit [unit_of [$inst getName]/]
  if {![info exists registers($unit)]} {
    set registers($unit) 0
    set macros($unit) 0
    set macro_area($unit) 0.0
  }
  if {[$master isBlock]} {
    foreach key [list $unit total] {
      incr macros($key)
      set macro_area($key) [expr {$macro_area($key) + $size}]
    }
  } else {
    incr cells
    set cell_area [expr {$cell_area + $size}]
    if {[$master isSequential]} {
      incr registers($unit)
      incr registers(total)
    }
  }
}
puts $out ""
puts $out [format "  %-10s %9s %7s %12s" Unit Registers Macros "Macro um2"]
foreach unit [concat [lsort [lsearch -all -inline -not [array names registers] total]] total] {
  if {$registers($unit) == 0 && $macros($unit) == 0} {
    continue
  }
  puts $out [format "  %-10s %9d %7d %12.1f" $unit $registers($unit) $macros($unit) \
    $macro_area($unit)]
}
puts $out ""
puts $out [format "Standard cells %d of %.1f um2, macros %d of %.1f um2" $cells $cell_area \
  $macros(total) $macro_area(total)]

# Check routing and router DRC of the layout
if {$stage eq "final"} {
  set unrouted 0
  foreach net [$block getNets] {
    if {[$net getSigType] in {POWER GROUND}} {
      continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
      incr unrouted
    }
  }
  set handle [open $::env(REPORTS_DIR)/5_route_drc.rpt]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  puts $out ""
  puts $out "Unrouted nets $unrouted, router DRC violations $violations"
  if {$unrouted > 0 || $violations > 0} {
    lappend failed_checks "$unrouted unrouted nets and $violations DRC violations"
  }
}
puts $out ""
if {[llength $failed_checks] == 0} {
  puts $out "Result: every check met"
} else {
  puts $out "Result: not met, [join $failed_checks {, }]"
}
close $out
puts "timing: $cells cells of [format %.1f $cell_area] um2 and $macros(total) macros"

# Write the detail of the worst paths
report_checks -path_delay max -corner WC -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $detail
report_checks -path_delay max -corner BC -group_path_count $path_count -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $detail
report_checks -path_delay min -corner BC -group_path_count 1 -fields {fanout cap slew} -digits 1 \
  >> $detail
puts "timing: wrote $report and $detail"

# Fail any stage whose constraints miss part of the design, and the routed design on any check
if {[llength $constraint_failures] > 0} {
  error "[current_design] constraints fail: [join $constraint_failures {, }]"
}
if {$stage eq "final" && [llength $failed_checks] > 0} {
  error "[current_design] fails: [join $failed_checks {, }]"
}
