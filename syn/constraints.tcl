# Constraint checks of a timing run

# Expand bit ranges such as [270:246,179] into bit numbers
proc expand_bits {ranges} {
  set bits {}
  foreach part [split [string trim $ranges {[]}] ,] {
    if {[regexp {^([0-9]+):([0-9]+)$} $part match high low]} {
      for {set bit $high} {$bit >= $low} {incr bit -1} {
        lappend bits $bit
      }
    } elseif {[string is integer -strict $part]} {
      lappend bits $part
    } else {
      error "constraints: bad bit range $ranges"
    }
  }
  return $bits
}

# Write port bits as buses with bit ranges, ras_top_value_i[37:0] for example
proc port_groups {names} {
  set groups [dict create]
  foreach name $names {
    set base $name
    set bit {}
    regexp {^(.*)\[([0-9]+)\]$} $name match base bit
    dict lappend groups $base $bit
  }
  set result {}
  foreach base [lsort -dictionary [dict keys $groups]] {
    set bits [lsearch -all -inline -not [dict get $groups $base] {}]
    if {[llength $bits] == 0} {
      lappend result $base
      continue
    }
    set bits [lsort -integer -decreasing -unique $bits]
    set parts {}
    set high [lindex $bits 0]
    set low $high
    foreach bit [concat [lrange $bits 1 end] -2] {
      if {$bit == $low - 1} {
        set low $bit
        continue
      }
      lappend parts [expr {$high == $low ? $high : "$high:$low"}]
      set high $bit
      set low $bit
    }
    lappend result "$base\[[join $parts ,]\]"
  }
  return $result
}

# Read the ports that an SDC names and the ports that it leaves untimed
# The untimed ports are the comment list that make budgets writes. A port looked up with
# get_ports -quiet may be absent, so it is not taken.
proc read_sdc_ports {file} {
  set named {}
  set untimed {}
  set listing 0
  set handle [open $file]
  while {[gets $handle line] >= 0} {
    if {[string match "# Leave untimed*" $line]} {
      set listing 1
      continue
    }
    if {$listing && [string match "#*" $line]} {
      if {![regexp {^#\s+([A-Za-z_][A-Za-z0-9_]*)(\[[0-9:,]+\])? \((input|output), [a-z ]+\)$} \
        $line match base ranges]} {
        error "constraints: unparsed line in the untimed ports of $file: $line"
      }
      if {$ranges eq ""} {
        lappend untimed $base
      }
      foreach bit [expand_bits $ranges] {
        lappend untimed "$base\[$bit\]"
      }
      continue
    }
    set listing 0
    foreach {match names} [regexp -all -inline {\[get_ports \{(.*?)\}\]} $line] {
      lappend named {*}$names
    }
    foreach {match name} [regexp -all -inline {\[get_ports ([^-\s\{\$\[][^\s\]]*)\]} $line] {
      lappend named $name
    }
  }
  close $handle
  return [list [lsort -unique $named] [lsort -unique $untimed]]
}

# Collect the port delays and constants that the timer holds
# The timer's own SDC gives one line per port and edge, so every delay is read back as applied.
# Each key is port,direction,min or max,rise or fall.
proc read_port_delays {file} {
  write_sdc -no_timestamp $file
  set delays [dict create]
  set constants [dict create]
  set handle [open $file]
  while {[gets $handle line] >= 0} {
    if {[regexp {^set_case_analysis \S+ \[get_ports \{(.*)\}\]$} $line match names]} {
      foreach name $names {
        dict set constants $name 1
      }
      continue
    }
    if {![regexp {^set_(input|output)_delay } $line match direction]} {
      continue
    }
    if {![regexp {\[get_ports \{(.*)\}\]$} $line match names]} {
      error "constraints: unparsed port delay in $file: $line"
    }
    set limits {}
    set edges {}
    foreach word [split $line] {
      switch -- $word {
        -min { lappend limits min }
        -max { lappend limits max }
        -rise { lappend edges rise }
        -fall { lappend edges fall }
      }
    }
    if {[llength $limits] == 0} {
      set limits {min max}
    }
    if {[llength $edges] == 0} {
      set edges {rise fall}
    }
    foreach name $names {
      foreach limit $limits {
        foreach edge $edges {
          dict set delays $name,$direction,$limit,$edge 1
        }
      }
    }
  }
  close $handle
  return [list $delays $constants]
}

# Read the endpoints that the timer leaves unconstrained
# Any line other than the count and the endpoint names stops the run, as does a count that differs
# from the names listed.
proc read_unconstrained {file} {
  check_setup -verbose -unconstrained_endpoints > $file
  set endpoints {}
  set count 0
  set handle [open $file]
  while {[gets $handle line] >= 0} {
    if {[regexp {^Warning: There (is|are) ([0-9]+) unconstrained endpoints?\.$} $line match verb number]} {
      set count $number
    } elseif {$count > 0 && [regexp {^\s+(\S+)$} $line match name]} {
      lappend endpoints $name
    } elseif {[string trim $line] ne ""} {
      error "constraints: unparsed line in $file: $line"
    }
  }
  close $handle
  if {[llength $endpoints] != $count} {
    error "constraints: $file counts $count unconstrained endpoints and lists [llength $endpoints]"
  }
  return $endpoints
}

# Check the SDC against the design, and list every miss under Constraints in the report
# Every data port needs a minimum and a maximum delay for both edges unless it is held constant
# or the SDC lists it as untimed. Returns the failed checks.
proc check_constraints {out sdc work_stem} {
  lassign [read_sdc_ports $sdc] named untimed
  lassign [read_port_delays ${work_stem}_applied.sdc] delays constants
  set untimed_set [dict create]
  foreach name $untimed {
    dict set untimed_set $name 1
  }

  # Check the ports that the SDC names
  set absent {}
  foreach name [concat $named $untimed] {
    if {[llength [get_ports -quiet $name]] == 0} {
      lappend absent $name
    }
  }

  # Check the delays of every data port
  set undelayed [dict create]
  set ports 0
  foreach {direction ports_of} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $ports_of {
      set name [get_full_name $port]
      incr ports
      if {[dict exists $untimed_set $name] || [dict exists $constants $name]} {
        continue
      }
      set missing {}
      foreach limit {min max} {
        foreach edge {rise fall} {
          if {![dict exists $delays $name,$direction,$limit,$edge]} {
            lappend missing $limit
            break
          }
        }
      }
      if {[llength $missing] > 0} {
        dict lappend undelayed "$direction, no [join $missing { or }] delay" $name
      }
    }
  }

  # Check the endpoints, leaving out the untimed outputs
  set unconstrained {}
  foreach endpoint [read_unconstrained ${work_stem}_check_setup.txt] {
    if {![dict exists $untimed_set $endpoint]} {
      lappend unconstrained $endpoint
    }
  }

  # Report each miss by bus
  set undelayed_bits 0
  set undelayed_groups {}
  dict for {reason names} $undelayed {
    incr undelayed_bits [llength $names]
    foreach group [port_groups $names] {
      lappend undelayed_groups "$group ($reason)"
    }
  }
  puts $out ""
  puts $out "Constraints of [file tail [file dirname $sdc]]/[file tail $sdc]"
  puts $out [format "  %d data port bits, %d untimed by the SDC, %d held constant" $ports \
    [llength $untimed] [dict size $constants]]
  set failed {}
  foreach {title failure count groups} [list \
    "Port bits without a minimum or maximum delay" "port bits without delays" \
    $undelayed_bits $undelayed_groups \
    "Port bits named in the SDC that the design lacks" "absent port bits named in the SDC" \
    [llength $absent] [port_groups $absent] \
    "Unconstrained endpoints" "unconstrained endpoints" \
    [llength $unconstrained] [port_groups $unconstrained]] {
    puts $out [format "  %-48s %6d" $title $count]
    foreach group [lrange $groups 0 29] {
      puts $out "    $group"
    }
    if {[llength $groups] > 30} {
      puts $out "    and [expr {[llength $groups] - 30}] more groups in the log"
      foreach group $groups {
        puts "constraints: $failure: $group"
      }
    }
    if {$count > 0} {
      lappend failed "$count $failure"
    }
  }
  return $failed
}
