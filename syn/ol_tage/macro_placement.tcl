# ol_tage macro placement

# The macros stand in seven columns of two, one column for each table half pair and one for the
# bimodal arrays, away from every edge of the core. A macro blocks M2 to M4 and has its pins on
# one long side, so the columns of a table pair stand back to back with their pins facing open
# channels, and no port sits behind a macro. The gap between the two macros of a column and the
# strips above and below the columns carry the horizontal routes across the block.
# The macro placer had put the macros against the left and bottom edges with 4 um channels
# between them, which left 351 global routing overflows behind them.

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_width [expr {[ord::dbu_to_microns [$core xMax]] - $core_x}]
set core_height [expr {[ord::dbu_to_microns [$core yMax]] - $core_y}]

# Size the columns and channels
set table_width 8.93
set bim_width 8.36
set macro_height 42.0
set back_gap 4.0
set column_gap 14.0
set macro_width [expr {6 * $table_width + $bim_width + 3 * $back_gap}]
set free_width [expr {$core_width - $macro_width}]
set channel_weights {14 18 18 20 14}
set weight_sum [tcl::mathop::+ {*}$channel_weights]
set channels {}
foreach weight $channel_weights {
  lappend channels [expr {$free_width * $weight / $weight_sum}]
}
set column_height [expr {2 * $macro_height + $column_gap}]
set bottom_y [expr {$core_y + ($core_height - $column_height) / 2.0}]
set top_y [expr {$bottom_y + $macro_height + $column_gap}]
puts "ol_tage macros: core [format %.1f $core_width] by [format %.1f $core_height] um,\
  channels [join [lmap channel $channels {format %.1f $channel}] { }] um"

# Place one column of two macros
# R0 keeps the pins on the left side and MY turns them to the right.
proc place_column {names x orientation} {
  foreach name $names y [list $::bottom_y $::top_y] {
    set inst [$::block findInst [string map {[ \\[ ] \\]} $name]]
    if {$inst eq "NULL"} {
      set inst [$::block findInst $name]
    }
    if {$inst eq "NULL"} {
      error "ol_tage macros: no instance $name"
    }
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
  }
}

# Place the table pairs and the bimodal column from left to right
set x [expr {$core_x + [lindex $channels 0]}]
foreach {left right} {0 1 2 3 4 5} channel [lrange $channels 1 3] {
  set halves {}
  foreach table [list $left $right] {
    lappend halves [list "gen_table\[$table\].u_table.gen_half\[0\].u_sram.gen_tail34.u_macro" \
      "gen_table\[$table\].u_table.gen_half\[1\].u_sram.gen_tail34.u_macro"]
  }
  place_column [lindex $halves 0] $x R0
  set x [expr {$x + $table_width + $back_gap}]
  place_column [lindex $halves 1] $x MY
  set x [expr {$x + $table_width + $channel}]
}
place_column {u_bim_hyst.gen_tail32.u_macro u_bim_pred.gen_tail32.u_macro} $x R0
