# Sourced by the flow before it places the back end's pins, once the
# macros are fixed. Inputs keep to the left edge and to the stretches of
# the top and bottom edges left of the macro rows, so no input pin faces a
# macro. The outputs take the right edge between the rows, except the
# data unit's credit return, which leaves on the left beside the data
# unit's pushes.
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
# Every stretch keeps 6 um clear of the macros.
set clearance 6.0
set input_end [expr {double($left) / $dbu - $clearance}]
set output_start [expr {double($bottom_row) / $dbu + $clearance}]
set output_end [expr {double($top_row) / $dbu - $clearance}]

# BUSES
# The queue data splits between the left edge and the bottom stretch.
set data {}
foreach term [$block getBTerms] {
  if { [string match bp_data* [$term getName]] } {
    lappend data [$term getName]
  }
}
set data [lsort -dictionary $data]
set half [expr {[llength $data] / 2}]

# OUTPUTS
set outputs {}
foreach term [$block getBTerms] {
  if { [$term getIoType] eq "OUTPUT" && ![string match dp_* [$term getName]] } {
    lappend outputs [$term getName]
  }
}

set_io_pin_constraint -pin_names {me_* bp_push* dp_* data_idle*} -region left:*
set_io_pin_constraint -pin_names [lrange $data 0 [expr {$half - 1}]] -region left:*
set_io_pin_constraint -pin_names [lrange $data $half end] -region bottom:0-$input_end
set_io_pin_constraint -pin_names {cfg_* hart_enable fabric_reset fifo_free* clk_core rst_core_n} \
  -region top:0-$input_end
set_io_pin_constraint -pin_names $outputs -region right:$output_start-$output_end
