# Worst paths from named registers and macros of the synthesized design

source $::env(SCRIPTS_DIR)/load.tcl

set report $::env(PATHS_REPORT)
set detail [file rootname $report]_paths.rpt
set path_count 10

load_design 1_synth.odb 1_synth.sdc
set sta_recovery_removal_checks_enabled 0

# Match register and macro names against each pattern
# A pattern is a Tcl regular expression, because the flattened names hold brackets and dots.
set launch_cells [concat [all_registers -cells] [get_cells -hierarchical -filter is_memory]]

set out [open $report w]
puts $out "Design [current_design], clock clk_i at [format %.0f [get_property [get_clocks clk_i] period]] ps,\
  netlist of make synth, ideal clocks and no wire load"
set detail_out [open $detail w]
close $detail_out

foreach pattern $::env(PATHS_FROM) {
  set cells {}
  foreach cell $launch_cells {
    if {[regexp -- $pattern [get_full_name $cell]]} {
      lappend cells $cell
    }
  }
  if {[llength $cells] == 0} {
    error "no register or macro matches $pattern"
  }
  set clock_pins [get_pins -of_objects $cells -filter "is_clock"]
  puts "paths: $pattern matches [llength $cells] registers and macros"
  puts $out ""
  puts $out "From $pattern, [llength $cells] registers and macros"

  # List the worst setup paths of each corner, one per endpoint
  foreach corner {WC BC} {
    set paths [find_timing_paths -path_delay max -corner $corner -from $clock_pins \
      -group_path_count $path_count -endpoint_path_count 1 -sort_by_slack]
    if {[llength $paths] == 0} {
      error "no constrained path from $pattern at corner $corner"
    }
    puts $out "  Corner $corner, worst setup paths, one per endpoint"
    puts $out [format "  %9s  %s" "Slack/ps" "Startpoint -> endpoint"]
    foreach path [lrange $paths 0 [expr {$path_count - 1}]] {
      puts $out [format "  %9.1f  %s -> %s" [get_property $path slack] \
        [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
    }
  }
  report_checks -path_delay max -corner WC -from $clock_pins -fields {fanout cap slew} -digits 1 \
    >> $detail
}
close $out
puts "paths: wrote $report and $detail"
