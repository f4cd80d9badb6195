# Sourced by a block's pin file once the register files are fixed. It
# sets input_end, the end of the top and bottom stretches left of the
# macro rows, and output_start and output_end, the stretch of the right
# edge between the rows, each 6 um clear of the macros, in microns.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {[[$block getDieArea] dy] / 2}]

# MACRO ROWS
set left [[$block getDieArea] xMax]
set bottom_row [[$block getDieArea] yMin]
set top_row [[$block getDieArea] yMax]
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set box [$inst getBBox]
  set left [expr {min($left, [$box xMin])}]
  if { [$box yMin] < $middle } {
    set bottom_row [expr {max($bottom_row, [$box yMax])}]
  } else {
    set top_row [expr {min($top_row, [$box yMin])}]
  }
}

# EDGE STRETCHES
set clearance 6.0
set input_end [expr {double($left) / $dbu - $clearance}]
set output_start [expr {double($bottom_row) / $dbu + $clearance}]
set output_end [expr {double($top_row) / $dbu - $clearance}]
