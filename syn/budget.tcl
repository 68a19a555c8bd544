# Block port budgets from the hierarchical netlist

set step $::env(BUDGET_STEP)
set out_dir $::env(BUDGET_DIR)
set blocks $::env(BUDGET_BLOCKS)
set allowance 150.0
set room 375.0
set pass_weight 25.0
set insertion [dict create WC $::env(BUDGET_INSERTION_WC) BC $::env(BUDGET_INSERTION_BC)]
set uncertainty [dict create setup 20.0 hold 10.0]

# Read a number from a pin property, empty when the pin is not timed
proc number {value} {
  if {[string is double -strict $value] && abs($value) < 1e20} {
    return $value
  }
  return {}
}

# Name the block instance that holds a leaf pin, or top
proc owner {name} {
  set first [lindex [split $name /] 0]
  if {$first ne $name && [dict exists $::block_of $first]} {
    return $first
  }
  return top
}

proc vertex {pin} {
  return [lindex [sta::Pin_vertices $pin] 0]
}

# Give a pin's late arrival and required time, or early arrival and hold requirement
# The worse of rise and fall is taken for each.
proc timing {pin} {
  set arrival {}
  set required {}
  foreach edge {rise fall} {
    set late [number [get_property $pin arrival_${::mode}_$edge]]
    set slack [number [get_property $pin slack_${::mode}_$edge]]
    if {$late eq "" || $slack eq ""} {
      continue
    }
    if {$::mode eq "max"} {
      set limit [expr {$late + $slack}]
      if {$arrival eq "" || $late > $arrival} { set arrival $late }
      if {$required eq "" || $limit < $required} { set required $limit }
    } else {
      set limit [expr {$late - $slack}]
      if {$arrival eq "" || $late < $arrival} { set arrival $late }
      if {$required eq "" || $limit > $required} { set required $limit }
    }
  }
  return [list $arrival $required]
}

# Give the delay of an edge in ps, the worst arc for the analysis
proc edge_delay {edge} {
  set index [expr {$::mode eq "max" ? 1 : 0}]
  set delay {}
  foreach arc [$edge timing_arcs] {
    set value [expr {[lindex [$edge arc_delays $arc] $index] * 1e12}]
    if {$delay eq "" || ($::mode eq "max" ? $value > $delay : $value < $delay)} {
      set delay $value
    }
  }
  return $delay
}

# Find the edge between two consecutive path pins
proc edge_between {from to} {
  set iterator [[vertex $from] out_edge_iterator]
  set found {}
  while {[$iterator has_next]} {
    set edge [$iterator next]
    if {[$edge to_pin] eq $to} {
      set found $edge
      break
    }
  }
  $iterator finish
  return $found
}

# Trace the worst path through a leaf load
# The part before the load is the worst slack path that STA keeps at it. The part after it
# follows, from each pin, the fanout with the tightest requirement less the edge delay.
proc trace {load} {
  set pins {}
  set previous {}
  set path [sta::vertex_worst_slack_path [vertex $load] $::mode]
  set ::load_arrival [expr {[sta::Path_arrival $path] * 1e12}]
  foreach pin [sta::Path_pins $path] {
    if {$previous ne ""} {
      set edge [edge_between $pin $previous]
      if {$edge eq ""} {
        error "no edge from [get_full_name $pin] to [get_full_name $previous]"
      }
      if {[$edge role] ne "wire" && [$edge role] ne "combinational" && [$edge role] ne "tristate enable"} {
        set pins [linsert $pins 0 $pin]
        break
      }
    }
    set pins [linsert $pins 0 $pin]
    set previous $pin
  }
  set pin $load
  for {set count 0} {$count < 2000} {incr count} {
    set best {}
    set best_value {}
    set iterator [[vertex $pin] out_edge_iterator]
    while {[$iterator has_next]} {
      set edge [$iterator next]
      set role [$edge role]
      if {$role ne "wire" && $role ne "combinational"} {
        continue
      }
      set required [lindex [timing [$edge to_pin]] 1]
      if {$required eq ""} {
        continue
      }
      set value [expr {$required - [edge_delay $edge]}]
      if {$best eq "" || ($::mode eq "max" ? $value < $best_value : $value > $best_value)} {
        set best [$edge to_pin]
        set best_value $value
      }
    }
    $iterator finish
    if {$best eq ""} {
      break
    }
    lappend pins $best
    set pin $best
  }
  return $pins
}

# Split a traced path into segments of one owner
# Each segment is {owner delay first_pin last_pin}. The path is cut at every change of owner and
# at the edge into the load of the pin being budgeted, which also marks a block fed back into
# itself through the top. Arrivals are counted by edge delays from the load's arrival on the path.
proc segments {pins cut_load} {
  set first [lindex $pins 0]
  set time 0.0
  set previous $first
  foreach pin [lrange $pins 1 end] {
    if {$previous eq $cut_load} {
      break
    }
    set time [expr {$time + [edge_delay [edge_between $previous $pin]]}]
    set previous $pin
  }
  set time [expr {$::load_arrival - $time}]
  set result {}
  set owner [owner [get_full_name $first]]
  set delay 0.0
  set start $first
  set arrivals [dict create $first $time]
  set previous $first
  foreach pin [lrange $pins 1 end] {
    set edge [edge_between $previous $pin]
    set step [edge_delay $edge]
    set time [expr {$time + $step}]
    dict set arrivals $pin $time
    set next_owner [owner [get_full_name $pin]]
    if {$next_owner ne $owner || $pin eq $cut_load} {
      lappend result [list $owner $delay $start $previous]
      set owner $next_owner
      set delay 0.0
      set start $pin
    } else {
      set delay [expr {$delay + $step}]
    }
    set previous $pin
  }
  lappend result [list $owner $delay $start $previous]
  return [list $result $arrivals]
}


# Give the figure of the boundary after segment index
# Setup holds back the allowance for every crossing and hold none. The rest of the slack is
# shared over the block segments by their logic, and the uncertainty that each block's own run
# takes again is given back. Entering a block is a crossing, and so is ending in the top.
proc figure {segments arrivals slack index is_input} {
  set count [llength $segments]
  set entries {}
  set blocks 0
  set weights 0.0
  for {set i 0} {$i < $count} {incr i} {
    lassign [lindex $segments $i] owner delay
    lappend entries [expr {$i > 0 && $owner ne "top"}]
    if {$owner ne "top"} {
      incr blocks
      set weights [expr {$weights + $delay + $::pass_weight}]
    }
  }
  set crossings [expr [join $entries +]]
  if {$count > 1 && [lindex $segments end 0] eq "top"} {
    incr crossings
  }
  set allowance [expr {$::mode eq "max" ? $::allowance : 0.0}]
  set shared [expr {$slack - $allowance * $crossings + ($blocks - 1) * $::path_uncertainty}]
  set before 0.0
  set held [expr {$is_input ? $allowance : 0.0}]
  for {set i 0} {$i <= $index} {incr i} {
    lassign [lindex $segments $i] owner delay
    if {$owner ne "top"} {
      set before [expr {$before + $shared * ($delay + $::pass_weight) / $weights}]
    }
    if {[lindex $entries $i]} {
      set held [expr {$held + $allowance}]
    }
  }
  set arrival [dict get $arrivals [lindex $segments $index 3]]
  if {$::mode eq "max"} {
    return [list [expr {$arrival + $before + $held}] $crossings]
  }
  return [list [expr {$arrival - $before}] $crossings]
}

# Name a pin by its bus or register array, without bit indices or cell suffixes
proc bus_of {name} {
  regsub -all {\\} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  regsub -all {\$_[A-Za-z0-9_]*} $name {} name
  regsub -all {/_[0-9]+_/} $name {/_N_/} name
  return $name
}

# Find the block pin that a leaf pin reaches in one direction
proc block_pin {pin owner direction} {
  set iterator [sta::Pin_connected_pin_iterator $pin]
  set found {}
  while {[$iterator has_next]} {
    set other [$iterator next]
    set name [get_full_name $other]
    if {![sta::Pin_is_leaf $other] && [string match $owner/* $name] &&
        [get_property $other direction] eq $direction} {
      set found $name
      break
    }
  }
  $iterator finish
  return $found
}

# Describe a path by buses and the block pins it crosses, and give the logic in each block
proc describe {segments} {
  set path [bus_of [get_full_name [lindex $segments 0 2]]]
  set delays {}
  set last_index [expr {[llength $segments] - 1}]
  set index 0
  foreach segment $segments {
    lassign $segment owner delay first last
    if {$owner ne "top"} {
      if {$index > 0} {
        append path " -> [bus_of [block_pin $first $owner input]]"
      }
      if {$index < $last_index} {
        append path " -> [bus_of [block_pin $last $owner output]]"
      }
      lappend delays [format "%s %.0f" $owner $delay]
    }
    incr index
  }
  append path " -> [bus_of [get_full_name [lindex $segments end 3]]]"
  return [list $path [join $delays ", "]]
}

# Write bit indices as ranges, [3:0,7] for example
proc ranges {bits} {
  if {[lindex $bits 0] eq ""} {
    return ""
  }
  set bits [lsort -integer -decreasing $bits]
  set parts {}
  set high [lindex $bits 0]
  set low $high
  foreach bit [lrange $bits 1 end] {
    if {$bit == $low - 1} {
      set low $bit
      continue
    }
    lappend parts [expr {$high == $low ? $high : "$high:$low"}]
    set high $bit
    set low $bit
  }
  lappend parts [expr {$high == $low ? $high : "$high:$low"}]
  return "\[[join $parts ,]\]"
}

# Write the SDC of every block from the tables of both corners
if {$step eq "sdc"} {
  set period 2500.0
  set table [dict create]
  foreach corner {WC BC} {
    set file [open $out_dir/$corner.txt]
    while {[gets $file line] >= 0} {
      lassign $line block port direction kind value
      dict set table $block $port $corner [list $direction $kind $value]
    }
    close $file
  }
  foreach block $blocks {
    if {![dict exists $table $block]} {
      error "budget: no ports of $block were measured"
    }
    set groups [dict create]
    set clocks {}
    set named [dict create]
    dict for {port corners} [dict get $table $block] {
      foreach corner {WC BC} {
        if {![dict exists $corners $corner]} {
          error "budget: $block port $port has no $corner figure"
        }
      }
      lassign [dict get $corners WC] direction kind late
      set early [lindex [dict get $corners BC] 2]
      if {$kind eq "clock"} {
        lappend clocks $port
        continue
      }
      if {$kind eq "tied" && $direction eq "input" && $late in {0 1}} {
        dict lappend groups "case $late" $port
        continue
      }
      if {$kind ne "timed"} {
        set base $port
        set bit {}
        regexp {^(.*)\[([0-9]+)\]$} $port match base bit
        dict lappend named [list $base $direction [expr {$kind eq "open" ? "no load" : "tied off"}]] $bit
        continue
      }
      if {$direction eq "input"} {
        dict lappend groups "input -max [expr {int(ceil($late))}]" $port
        dict lappend groups "input -min [expr {int(floor($early))}]" $port
      } else {
        dict lappend groups "output -max [expr {int(ceil($period - $late))}]" $port
        dict lappend groups "output -min [expr {int(floor(-$early))}]" $port
      }
    }
    file mkdir $::env(BUDGET_SYN)/$block
    set sdc [open $::env(BUDGET_SYN)/$block/constraint.sdc w]
    puts $sdc "# $block constraints"
    puts $sdc ""
    puts $sdc "# Generated by make budgets (syn/budget.tcl) from the hierarchical timing of the block"
    puts $sdc "# netlists under ol_bpu at WC and BC, with clock trees of [dict get $insertion WC] ps (WC) and"
    puts $sdc "# [dict get $insertion BC] ps (BC) insertion delay. Edit the script, not this file."
    puts $sdc ""
    puts $sdc "# Define the clocks"
    puts $sdc "set clk_period [expr {int($period)}]"
    if {"clk_i" ni $clocks} {
      puts $sdc "create_clock -name clk_i -period \$clk_period"
    }
    foreach clock [lsort $clocks] {
      puts $sdc "create_clock -name $clock -period \$clk_period \[get_ports $clock\]"
    }
    puts $sdc "set_clock_uncertainty -setup [dict get $uncertainty setup] \[all_clocks\]"
    puts $sdc "set_clock_uncertainty -hold [dict get $uncertainty hold] \[all_clocks\]"
    puts $sdc ""
    puts $sdc "# Set port drive and load"
    puts $sdc "set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y \[all_inputs -no_clocks\]"
    puts $sdc "set_load 4 \[all_outputs\]"
    if {[dict size $named] > 0} {
      puts $sdc ""
      puts $sdc "# Leave untimed the ports with no load or a constant on the far side"
      foreach key [lsort [dict keys $named]] {
        lassign $key base direction reason
        puts $sdc "#   $base[ranges [dict get $named $key]] ($direction, $reason)"
      }
    }
    set cases [lsearch -all -inline [dict keys $groups] case*]
    if {[llength $cases] > 0} {
      puts $sdc ""
      puts $sdc "# Hold the inputs that ol_bpu ties off"
      foreach key $cases {
        set ports [lsort -dictionary [dict get $groups $key]]
        puts $sdc "set_case_analysis [lindex $key 1] \[get_ports {$ports}\]"
      }
    }
    puts $sdc ""
    puts $sdc "# Set port delays"
    foreach key [lsort -dictionary [dict keys $groups]] {
      lassign $key direction limit value
      if {$direction eq "case"} {
        continue
      }
      set ports [lsort -dictionary [dict get $groups $key]]
      puts $sdc "set_${direction}_delay $limit $value -clock clk_i \[get_ports {$ports}\]"
    }
    close $sdc
    puts "budget: wrote $::env(BUDGET_SYN)/$block/constraint.sdc, [dict size $named] ports named untimed"
  }
  exit
}

# Load the hierarchical design of one corner
set mode [expr {$step eq "WC" ? "max" : "min"}]
set path_uncertainty [dict get $uncertainty [expr {$mode eq "max" ? "setup" : "hold"}]]
foreach library $::env(BUDGET_LIBS) {
  read_liberty $library
}
foreach netlist [concat $::env(BUDGET_TOP) $::env(BUDGET_NETLISTS)] {
  read_verilog $netlist
}
link_design ol_bpu

# Constrain the top as syn/constraint.sdc does, with an ideal reset
# The reset is built into a buffer tree by the layouts. Before placement one BUFx2 drives its
# 18,000 pins, which puts it 41 ns late, so rst_ni gets no driving cell and no transition.
set period 2500.0
create_clock -name clk_i -period $period [get_ports clk_i]
set_clock_uncertainty -setup [dict get $uncertainty setup] [all_clocks]
set_clock_uncertainty -hold [dict get $uncertainty hold] [all_clocks]
set data_inputs [all_inputs -no_clocks]
set_input_delay -max [expr {0.30 * $period}] -clock clk_i $data_inputs
set_input_delay -min [expr {0.05 * $period}] -clock clk_i $data_inputs
set_output_delay -max [expr {0.30 * $period}] -clock clk_i [all_outputs]
set_output_delay -min [expr {0.05 * $period}] -clock clk_i [all_outputs]
set driven_inputs {}
foreach port $data_inputs {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend driven_inputs $port
  }
}
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $driven_inputs
set_input_transition 0 [get_ports rst_ni]
set_load 4 [all_outputs]
puts "budget: $step corner, hierarchical design of ol_bpu linked"

# Find the block instances
set block_of [dict create]
foreach cell [get_cells *] {
  set block [get_property $cell ref_name]
  if {$block in $blocks} {
    dict set block_of [get_full_name $cell] $block
  }
}
foreach block $blocks {
  set count [llength [lsearch -all [dict values $block_of] $block]]
  if {$count != 1} {
    error "budget: $count instances of $block in ol_bpu, not one"
  }
}

# Sort the pins of one flat net into leaf drivers and loads inside and outside a block
proc net_pins {pin instance} {
  set sides [dict create inside_drivers {} inside_loads {} outside_drivers {} outside_loads {}]
  set iterator [sta::Pin_connected_pin_iterator $pin]
  while {[$iterator has_next]} {
    set other [$iterator next]
    set name [get_full_name $other]
    if {[string first / $name] >= 0 && ![sta::Pin_is_leaf $other]} {
      continue
    }
    set side [expr {[owner $name] eq $instance ? "inside" : "outside"}]
    if {[sta::Pin_is_driver $other]} {
      dict lappend sides ${side}_drivers $other
    }
    if {[sta::Pin_is_load $other]} {
      dict lappend sides ${side}_loads $other
    }
  }
  $iterator finish
  return $sides
}

# Model each block's clock tree as a latency on its clock pins
# A clock pin is one whose net reaches registers or macros inside the block with a clock. The
# top's own registers get the same latency.
set latency [dict get $insertion $step]
set clock_pins [dict create]
dict for {instance block} $block_of {
  foreach pin [get_pins $instance/*] {
    set name [get_full_name $pin]
    if {![regexp {clk} [lindex [split $name /] end]] || [regexp {_en_i$} $name]} {
      continue
    }
    set clocked 0
    foreach load [dict get [net_pins $pin $instance] inside_loads] {
      if {[llength [get_property $load clocks]] > 0} {
        set clocked 1
        break
      }
    }
    if {$clocked} {
      dict set clock_pins $name 1
      set_clock_latency $latency $pin
    }
  }
}
set top_clock_pins {}
foreach pin [concat [all_registers -clock_pins] \
  [get_pins -of_objects [get_cells -hierarchical -filter is_memory] -filter "direction == input && is_clock"]] {
  if {[owner [get_full_name $pin]] eq "top"} {
    lappend top_clock_pins $pin
  }
}
if {[llength $top_clock_pins] > 0} {
  set_clock_latency $latency $top_clock_pins
}
puts "budget: [dict size $clock_pins] block clock pins and [llength $top_clock_pins] top register clock pins at $latency ps latency"
report_worst_slack -$mode

# Measure every bit of every block pin
set rows {}
set untimed {}
set short [dict create]
set worst [dict create]
set count 0
dict for {instance block} $block_of {
  foreach pin [get_pins $instance/*] {
    set name [get_full_name $pin]
    set port [string range $name [expr {[string length $instance] + 1}] end]
    set direction [get_property $pin direction]
    if {[dict exists $clock_pins $name]} {
      lappend rows [list $block $port $direction clock 0]
      continue
    }
    set sides [net_pins $pin $instance]
    if {$direction eq "input"} {
      set drivers [dict get $sides outside_drivers]
      set loads [dict get $sides inside_loads]
    } else {
      set drivers [dict get $sides inside_drivers]
      set loads [dict get $sides outside_loads]
    }
    if {[llength $loads] == 0} {
      lappend rows [list $block $port $direction open 0]
      continue
    }
    set value [sta::pin_sim_logic_value [lindex [concat $drivers $loads] 0]]
    if {[llength $drivers] == 0 || $value in {0 1}} {
      lappend rows [list $block $port $direction tied [expr {$value in {0 1} ? $value : "X"}]]
      continue
    }

    # Take the far load with the worst slack, which is the pin's slack
    set load {}
    set slack {}
    foreach candidate $loads {
      set value {}
      foreach edge {rise fall} {
        set edge_slack [number [get_property $candidate slack_${mode}_$edge]]
        if {$edge_slack ne "" && ($value eq "" || $edge_slack < $value)} {
          set value $edge_slack
        }
      }
      if {$value eq ""} {
        continue
      }
      if {$slack eq "" || $value < $slack} {
        set slack $value
        set load $candidate
      }
    }
    if {$load eq ""} {
      lappend untimed "$block $port"
      continue
    }

    # Trace its path and place the boundary
    lassign [segments [trace $load] $load] segments arrivals
    set index -1
    for {set i 1} {$i < [llength $segments]} {incr i} {
      if {[lindex $segments $i 2] eq $load} {
        set index [expr {$i - 1}]
      }
    }
    if {$index < 0} {
      lappend untimed "$block $port (path not found)"
      continue
    }
    lassign [figure $segments $arrivals $slack $index [expr {$direction eq "input"}]] value crossings
    lappend rows [list $block $port $direction timed [format %.1f $value]]
    if {![dict exists $worst $block] || $slack < [dict get $worst $block]} {
      dict set worst $block $slack
    }
    if {$mode eq "max" && $slack < $room} {
      lassign [describe $segments] key delays
      set key "$crossings crossings: $key"
      if {![dict exists $short $key]} {
        dict set short $key [list $slack 0 $delays]
      }
      lassign [dict get $short $key] worst_slack bits worst_delays
      if {$slack < $worst_slack} {
        set worst_slack $slack
        set worst_delays $delays
      }
      dict set short $key [list $worst_slack [incr bits] $worst_delays]
    }
    if {[incr count] % 2000 == 0} {
      puts "budget: $count port bits measured"
    }
  }
}

# Write the table, the short paths and the worst slack of each block
set file [open $out_dir/$step.txt w]
foreach row $rows {
  puts $file $row
}
close $file
if {$mode eq "max"} {
  set file [open $out_dir/short_paths.txt w]
  puts $file "Paths across block boundaries with less than [format %.0f $room] ps of WC setup slack in the"
  puts $file "hierarchical design before placement, grouped by bus. Each entry gives the worst slack, the"
  puts $file "number of block pin bits whose worst path is in the group, the number of boundary crossings"
  puts $file "(150 ps each is held back), the path from its start through the input and output pins of each"
  puts $file "block to its end, and the logic delay (ps) in each block on the worst path of the group."
  set groups {}
  dict for {key value} $short {
    lappend groups [concat $value [list $key]]
  }
  foreach group [lsort -real -index 0 $groups] {
    lassign $group slack bits delays path
    puts $file ""
    puts $file [format "%.1f ps, %d bits: %s" $slack $bits $path]
    puts $file "  logic: $delays"
  }
  close $file
  puts "budget: [dict size $short] path groups below [format %.0f $room] ps in $out_dir/short_paths.txt"
}
set file [open $out_dir/${step}_worst.txt w]
foreach block [lsort [dict keys $worst]] {
  puts $file [format "%-12s %8.1f" $block [dict get $worst $block]]
}
close $file
puts "budget: $count port bits timed at $step, worst slack by block in $out_dir/${step}_worst.txt"
if {[llength $untimed] > 0} {
  puts "budget: [llength $untimed] port bits could not be timed:"
  foreach bit $untimed {
    puts "  $bit"
  }
  exit 1
}
