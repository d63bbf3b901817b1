# blocks of a split unit in rows, tallest first, with the free space of the core shared out
# evenly between the rows and between the blocks of each row, so that every block has a
# channel on each side for the buses between blocks and for the unit's own logic
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set left [expr {[$core xMin] / double($dbu)}]
set bottom [expr {[$core yMin] / double($dbu)}]
set core_width [expr {([$core xMax] - [$core xMin]) / double($dbu)}]
set core_height [expr {([$core yMax] - [$core yMin]) / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$inst getName] [expr {[$master getWidth] / double($dbu)}] \
      [expr {[$master getHeight] / double($dbu)}]]
  }
}
set macros [lsort -real -decreasing -index 2 $macros]
set count [llength $macros]
if {$count == 0} {
  return
}

proc rows_height {rows} {
  set height 0
  foreach row $rows {
    set height [expr {$height + [lindex $row 0 2]}]
  }
  return $height
}

proc row_width {row} {
  set width 0
  foreach macro $row {
    set width [expr {$width + [lindex $macro 1]}]
  }
  return $width
}

# the number of blocks to a row that gives the widest narrowest channel
set best_gap -1
for {set columns 1} {$columns <= $count} {incr columns} {
  set rows {}
  for {set i 0} {$i < $count} {incr i $columns} {
    lappend rows [lrange $macros $i [expr {$i + $columns - 1}]]
  }
  set gap [expr {($core_height - [rows_height $rows]) / ([llength $rows] + 1)}]
  foreach row $rows {
    set gap [expr {min($gap, ($core_width - [row_width $row]) / ([llength $row] + 1))}]
  }
  if {$gap > $best_gap} {
    set best_gap $gap
    set best_rows $rows
  }
}
if {$best_gap < 2 * max($halo_x, $halo_y)} {
  error "blocks do not fit in the core with channels of twice the halo"
}
puts "blocks in [llength $best_rows] rows, narrowest channel [format %.1f $best_gap] um"

set gap_y [expr {($core_height - [rows_height $best_rows]) / ([llength $best_rows] + 1)}]
set y [expr {$bottom + $gap_y}]
foreach row $best_rows {
  set gap_x [expr {($core_width - [row_width $row]) / ([llength $row] + 1)}]
  set x [expr {$left + $gap_x}]
  foreach macro $row {
    lassign $macro name width height
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap_x}]
  }
  set y [expr {$y + [lindex $row 0 2] + $gap_y}]
}
