# Sourced by the flow before it places the back end's pins, once the
# macros are fixed. Inputs keep to the left edge and to the stretches of
# the top and bottom edges left of the macro rows, so no input pin faces a
# macro. The outputs take the right edge between the rows, except the
# data unit's credit return, which leaves on the left beside the data
# unit's pushes.
source $::env(SBT_MACRO_EDGES_TCL)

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
