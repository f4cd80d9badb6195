# ROWS
# Sourced by the flow to place an encoder block's register files: half of
# them stand along the bottom edge and half along the top, pins to the
# left, from SBT_MACRO_ROW_START of the core width to its right end. The
# band between the rows stays free of macros, so the logic and every wire
# to the right-hand outputs cross it on M2 and M4. The left part of the
# top and bottom edges keeps room for input pins. The back end has
# sixteen register files and the data unit twelve.
set halo 2.0
set row_start $::env(SBT_MACRO_ROW_START)

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

set names {}
set height 0.0
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend names [$inst getName]
    set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
    set height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
  }
}
if { ![llength $names] || [llength $names] % 2 } {
  error "expected an even number of macros, found [llength $names]"
}
set per_row [expr {[llength $names] / 2}]

# Origins are snapped to 0.432 um in x and 2.16 um in y, common multiples
# of the site, the row and the M3 to M5 track pitches, so that every M4 pin
# lies on a track. Off the track grid the detailed router found no path
# into the pins of the top row (DRT-0255).
set grid_x 0.432
set grid_y 2.16
set first [expr {$core_left + $row_start * ($core_right - $core_left)}]
set pitch [expr {($core_right - $halo - $width - $first) / ($per_row - 1)}]
set rows [list \
  [expr {ceil(($core_bottom + $halo) / $grid_y) * $grid_y}] \
  [expr {floor(($core_top - $halo - $height) / $grid_y) * $grid_y}]]

# PLACEMENT
set index 0
foreach name [lsort -dictionary $names] {
  set inst [$block findInst $name]
  set x [expr {floor(($first + ($index % $per_row) * $pitch) / $grid_x) * $grid_x}]
  set y [lindex $rows [expr {$index / $per_row}]]
  $inst setOrient R0
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus LOCKED

  # The halo is a hard placement blockage, because the placer skips
  # its own halos once every macro is fixed.
  set box [$inst getBBox]
  odb::dbBlockage_create $block \
    [expr {[$box xMin] - round($halo * $dbu)}] [expr {[$box yMin] - round($halo * $dbu)}] \
    [expr {[$box xMax] + round($halo * $dbu)}] [expr {[$box yMax] + round($halo * $dbu)}]
  puts [format "placed %s at %.3f %.3f" $name $x $y]
  incr index
}
