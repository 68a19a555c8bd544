# Block placement of the top

# The blocks are packed in rows, largest first, and the free width of each row and the free
# height of the core are shared out evenly as channels, so that every block has routing space
# on all four sides. The macro placer found no balanced partitioning for the 13 blocks at 55%
# utilization.

set block [ord::get_db_block]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
set core_width [expr {[ord::dbu_to_microns [$core xMax]] - $core_x}]
set core_height [expr {[ord::dbu_to_microns [$core yMax]] - $core_y}]
set min_gap 12.0

# Collect the blocks, largest first
set blocks {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend blocks [list [$inst getName] [ord::dbu_to_microns [$master getWidth]] \
      [ord::dbu_to_microns [$master getHeight]]]
  }
}
set blocks [lsort -real -decreasing -index 2 $blocks]

# Fill the rows
set rows {}
set row {}
set row_width $min_gap
foreach entry $blocks {
  set width [lindex $entry 1]
  if {[llength $row] > 0 && $row_width + $width + $min_gap > $core_width} {
    lappend rows $row
    set row {}
    set row_width $min_gap
  }
  lappend row $entry
  set row_width [expr {$row_width + $width + $min_gap}]
}
lappend rows $row

# Share the free height between the rows
set rows_height 0.0
foreach row $rows {
  set rows_height [expr {$rows_height + [lindex $row 0 2]}]
}
set gap_y [expr {($core_height - $rows_height) / ([llength $rows] + 1)}]
if {$gap_y < $min_gap} {
  error "top blocks: [llength $rows] rows need [format %.1f $rows_height] um of\
    [format %.1f $core_height] um"
}

# Place every row, sharing its free width between its blocks
set y [expr {$core_y + $gap_y}]
foreach row $rows {
  set widths 0.0
  foreach entry $row {
    set widths [expr {$widths + [lindex $entry 1]}]
  }
  set gap_x [expr {($core_width - $widths) / ([llength $row] + 1)}]
  set x [expr {$core_x + $gap_x}]
  foreach entry $row {
    lassign $entry name width height
    puts [format "top blocks: %-10s at %7.1f %7.1f, %6.1f by %6.1f um" $name $x $y $width $height]
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap_x}]
  }
  set y [expr {$y + [lindex $row 0 2] + $gap_y}]
}
