# blocks of a split unit in rows, tallest first, with the free space of the core shared out
# evenly between the rows and between the blocks of each row, so that every block has a
# channel on each side for the buses between blocks and the unit's own logic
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

# as many blocks to a row as fit with their channels, at most the square root of the count
set columns [expr {int(ceil(sqrt($count)))}]
while {1} {
  set rows {}
  for {set i 0} {$i < $count} {incr i $columns} {
    lappend rows [lrange $macros $i [expr {$i + $columns - 1}]]
  }
  set fits 1
  foreach row $rows {
    set width 0
    foreach macro $row {
      set width [expr {$width + [lindex $macro 1]}]
    }
    if {$width + 2 * $halo_x * ([llength $row] + 1) > $core_width} {
      set fits 0
    }
  }
  if {$fits || $columns == 1} {
    break
  }
  incr columns -1
}

set height 0
foreach row $rows {
  set height [expr {$height + [lindex $row 0 2]}]
}
set gap_y [expr {($core_height - $height) / ([llength $rows] + 1)}]
if {$gap_y < 2 * $halo_y} {
  error "blocks do not fit in the core with their channels"
}

set y [expr {$bottom + $gap_y}]
foreach row $rows {
  set width 0
  foreach macro $row {
    set width [expr {$width + [lindex $macro 1]}]
  }
  set gap_x [expr {($core_width - $width) / ([llength $row] + 1)}]
  if {$gap_x < 2 * $halo_x} {
    error "blocks do not fit in the core with their channels"
  }
  set x [expr {$left + $gap_x}]
  foreach macro $row {
    lassign $macro name width height
    place_macro -macro_name $name -location [list $x $y] -orientation R0
    set x [expr {$x + $width + $gap_x}]
  }
  set y [expr {$y + [lindex $row 0 2] + $gap_y}]
}
