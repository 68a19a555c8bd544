# Port budgets of the hardened units from the whole-design netlist

source $::env(SCRIPTS_DIR)/load.tcl

set port_file $::env(BUDGET_PORTS)
set out_dir $::env(BUDGET_DIR)
set units $::env(BUDGET_UNITS)
set register_limit 150.0
set step 5.0
set default_max 750.0
set default_min 125.0
set insertion_max 200
set insertion_min 100

load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0
set period [get_property [get_clocks clk_i] period]
puts "budget: whole design loaded, clock period [format %.0f $period] ps"
report_worst_slack -max
report_worst_slack -min

# Index every net by its name without escapes
# A lookup by pattern scans every net of the design, so the index is built once.
puts "budget: indexing nets"
set net_index [dict create]
foreach net [get_nets *] {
  dict set net_index [string map {\\ {}} [get_full_name $net]] $net
}
puts "budget: [dict size $net_index] nets indexed"

# Measure one net: latest and earliest arrival and the matching required times
# Synthesis keeps one name per net, so the top-level wire, the top port bit and the unit's own
# port name are tried in turn. A property of a pin is the worst over both corners, which is WC
# for setup and BC for hold.
proc measure {names} {
  set net {}
  foreach name $names {
    if {[dict exists $::net_index $name]} {
      set net [dict get $::net_index $name]
      break
    }
  }
  if {$net eq ""} {
    return {}
  }
  set pins [get_pins -quiet -of_objects $net -filter "direction == output"]
  if {[llength $pins] == 0} {
    set pins [get_pins -quiet -of_objects $net -filter "direction == input"]
  }
  set arrival_max -1e30
  set required_max 1e30
  set arrival_min 1e30
  set required_min -1e30
  foreach pin $pins {
    foreach edge {rise fall} {
      set late [get_property $pin arrival_max_$edge]
      set setup [get_property $pin slack_max_$edge]
      set early [get_property $pin arrival_min_$edge]
      set hold [get_property $pin slack_min_$edge]
      if {abs($setup) < 1e20 && abs($late) < 1e20} {
        set arrival_max [expr {max($arrival_max, $late)}]
        set required_max [expr {min($required_max, $late + $setup)}]
      }
      if {abs($hold) < 1e20 && abs($early) < 1e20} {
        set arrival_min [expr {min($arrival_min, $early)}]
        set required_min [expr {max($required_min, $early - $hold)}]
      }
    }
  }
  if {$required_max > 1e20 || $required_min < -1e20} {
    return {}
  }
  return [list $arrival_max $required_max $arrival_min $required_min]
}

# Round a delay to the budget step, away from the side that eases the check
proc round_up {value} {
  return [expr {$::step * ceil($value / $::step)}]
}
proc round_down {value} {
  return [expr {$::step * floor($value / $::step)}]
}

# Group the bits of one port by their delays
proc add_group {groups_name key bit} {
  upvar $groups_name groups
  dict lappend groups $key $bit
}

# Read the unit ports and their top-level nets
set handle [open $port_file]
set port_lines [split [string trim [read $handle]] "\n"]
close $handle

foreach unit $units {
  puts "budget: measuring $unit"
  set table {}
  set delays {}
  set measured_bits 0
  set default_bits 0
  set inherited_bits 0
  set clocks {}
  foreach line $port_lines {
    lassign $line line_unit instance port direction bits
    if {$line_unit ne $unit} {
      continue
    }
    set width [llength $bits]
    set port_name [expr {$width == 1 ? $port : "$port\[%d\]"}]

    # Skip clock ports, which get a clock of their own
    if {[regexp {clk} $port] && $direction eq "input"} {
      lappend clocks $port
      continue
    }

    # Place each bit's boundary on its worst path in proportion to the delay on either side, so
    # that every unit along the path, including one that passes the bit straight through to
    # another unit, keeps a share of the path's slack in proportion to its own delay. Hold
    # slack is split in half at the boundary.
    set max_groups {}
    set min_groups {}
    set worst_arrival ""
    set worst_required ""
    set worst_slack ""
    set unmeasured 0
    set unmeasured_bits {}
    set port_max ""
    set port_min ""
    for {set index 0} {$index < $width} {incr index} {
      set bit [expr {$width - 1 - $index}]
      set name [lindex $bits $index]
      set bit_name [format $port_name $bit]
      set timing {}
      if {$name ne "const" && $name ne "unnamed"} {
        set timing [measure [list $name "$instance.$bit_name"]]
      }
      if {[llength $timing] == 0} {
        incr unmeasured
        lappend unmeasured_bits $bit_name
        continue
      }
      incr measured_bits
      lassign $timing arrival_max required_max arrival_min required_min
      set path_delay [expr {$arrival_max + $::period - $required_max}]
      if {$path_delay > 0} {
        set middle_max [expr {$arrival_max * $::period / $path_delay}]
      } else {
        set middle_max [expr {($arrival_max + $required_max) / 2.0}]
      }

      # Leave the receiving unit at least half of the time after the arrival
      # ABC merges logic across the boundary, so the named net can keep only a few of the bit's
      # sinks and show a much shorter path after the boundary than the receiving unit has
      # (tage_upd_req[0] reaches only a trace register and one gate of ol_tage). The arrival
      # is that of the net itself.
      set middle_max [expr {min($middle_max, ($arrival_max + $::period) / 2.0)}]

      set middle_min [expr {($arrival_min + $required_min) / 2.0}]
      if {$direction eq "input"} {
        set value_max [round_up $middle_max]
        set value_min [round_down $middle_min]
      } else {
        set value_max [round_up [expr {$::period - $middle_max}]]
        set value_min [round_down [expr {-$middle_min}]]
      }
      add_group max_groups $value_max $bit_name
      add_group min_groups $value_min $bit_name
      set port_max [expr {$port_max eq "" ? $value_max : max($port_max, $value_max)}]
      set port_min [expr {$port_min eq "" ? $value_min : min($port_min, $value_min)}]
      set slack [expr {$required_max - $arrival_max}]
      if {$worst_slack eq "" || $slack < $worst_slack} {
        set worst_slack $slack
      }
      if {$worst_arrival eq "" || $arrival_max > $worst_arrival} {
        set worst_arrival $arrival_max
      }
      if {$worst_required eq "" || $required_max < $worst_required} {
        set worst_required $required_max
      }
    }

    # Give bits that could not be timed the strictest budget of their port's timed bits, or the
    # default where no bit of the port was timed
    foreach bit_name $unmeasured_bits {
      if {$port_max eq ""} {
        incr default_bits
        add_group max_groups $default_max $bit_name
        add_group min_groups $default_min $bit_name
      } else {
        incr inherited_bits
        add_group max_groups $port_max $bit_name
        add_group min_groups $port_min $bit_name
      }
    }

    # Name the kind of port by its latest arrival
    if {$worst_arrival eq ""} {
      set kind "unmeasured"
    } elseif {$worst_arrival <= $register_limit} {
      set kind "register"
    } elseif {$worst_arrival <= $::period / 2.0} {
      set kind "early"
    } else {
      set kind "late"
    }
    lappend table [list $port $direction $width $kind $worst_arrival $worst_required $worst_slack \
      [lsort -real [dict keys $max_groups]] [lsort -real [dict keys $min_groups]] $unmeasured]
    lappend delays [list $direction $max_groups $min_groups]
  }

  # Write the budget table
  set handle [open $out_dir/$unit.txt w]
  puts $handle [format "%-24s %-6s %5s %-10s %9s %9s %9s %-21s %-21s %s" Port Dir Bits Kind \
    "Arrival" "Required" "Slack" "Max delay/ps" "Min delay/ps" "Unmeasured"]
  foreach row $table {
    lassign $row port direction width kind arrival required slack max_values min_values unmeasured
    set numbers {}
    foreach value [list $arrival $required $slack] {
      lappend numbers [expr {$value eq "" ? "-" : [format %.0f $value]}]
    }
    set max_range [format %.0f [lindex $max_values 0]]
    if {[llength $max_values] > 1} {
      append max_range " to [format %.0f [lindex $max_values end]]"
    }
    set min_range [format %.0f [lindex $min_values 0]]
    if {[llength $min_values] > 1} {
      append min_range " to [format %.0f [lindex $min_values end]]"
    }
    puts $handle [format "%-24s %-6s %5d %-10s %9s %9s %9s %-21s %-21s %d" $port \
      [string range $direction 0 2] $width $kind {*}$numbers $max_range $min_range $unmeasured]
  }
  close $handle

  # Write the unit SDC
  set handle [open $out_dir/$unit.sdc w]
  puts $handle "# $unit constraints"
  puts $handle ""
  puts $handle "# Generated by make budgets (syn/budget.tcl) from the whole-design netlist of make synth."
  puts $handle "# The boundary of each port bit is placed on its worst path in the whole design in"
  puts $handle "# proportion to the delay on either side, but no later than halfway from its arrival to"
  puts $handle "# the end of the period, and its hold slack is split in half. The table of ports is in"
  puts $handle "# budget.txt beside this file."
  puts $handle ""
  puts $handle "# Define the clocks"
  puts $handle "set clk_period [format %.0f $::period]"
  if {"clk_i" ni $clocks} {
    puts $handle "create_clock -name clk_i -period \$clk_period"
  }
  foreach clock $clocks {
    puts $handle "create_clock -name $clock -period \$clk_period \[get_ports $clock\]"
  }
  puts $handle ""
  puts $handle "# Set port drive and load"
  puts $handle "set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \[all_inputs -no_clocks\]"
  puts $handle "set_load 4 \[all_outputs\]"
  puts $handle ""
  puts $handle "# Add the clock insertion delay of the neighbouring block"
  puts $handle "# The budgets are measured with ideal clocks, while a laid-out block times its registers"
  puts $handle "# through its own clock tree. A neighbour's registers are as late as this block's, so each"
  puts $handle "# input is delayed and each output advanced by a typical insertion delay of a routed unit,"
  puts $handle "# the WC value for maximum and the BC value for minimum delays."
  puts $handle "set insertion_max $::insertion_max"
  puts $handle "set insertion_min $::insertion_min"
  puts $handle ""
  puts $handle "# Set port delays"
  foreach delay $delays {
    lassign $delay direction max_groups min_groups
    set command [expr {$direction eq "input" ? "set_input_delay" : "set_output_delay"}]
    foreach {kind groups} [list max $max_groups min $min_groups] {
      set sign [expr {$direction eq "input" ? "+" : "-"}]
      dict for {value ports} $groups {
        puts $handle "$command -$kind \[expr {[format %.0f $value] $sign \$insertion_$kind}\]\
          -clock clk_i \[get_ports {[lsort -dictionary $ports]}\]"
      }
    }
  }
  close $handle
  puts "budget: $unit has $measured_bits port bits timed, $inherited_bits from their port and\
    $default_bits at the default, clocks [join $clocks {, }]"
}
