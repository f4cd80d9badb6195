# Sourced by the flow before it places the data unit's pins, once the
# macros are fixed. The front end's pushes and the credit returned to it
# keep to the left edge and to the stretches of the top and bottom edges
# left of the macro rows, so no pin faces a macro. The packets to the back
# end, the idle flag and the back end's credit return take the right edge
# between the rows.
source $::env(SBT_MACRO_EDGES_TCL)

# The queue data splits between the left edge and the bottom stretch.
set data {}
foreach term [$block getBTerms] {
  if { [string match dq_data* [$term getName]] } {
    lappend data [$term getName]
  }
}
set data [lsort -dictionary $data]
set half [expr {[llength $data] / 2}]

set_io_pin_constraint -pin_names {dq_push* dq_take*} -region left:*
set_io_pin_constraint -pin_names [lrange $data 0 [expr {$half - 1}]] -region left:*
set_io_pin_constraint -pin_names [lrange $data $half end] -region bottom:0-$input_end
set_io_pin_constraint -pin_names {cfg_* hart_enable fabric_reset clk_core rst_core_n} \
  -region top:0-$input_end
set_io_pin_constraint -pin_names {dp_* data_idle} -region right:$output_start-$output_end
