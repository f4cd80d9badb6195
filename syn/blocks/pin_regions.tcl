# Sourced by the flow before it places a block's pins. Left to the pin
# placer, 605 of the front end's inputs landed on one edge, so the inputs
# are spread over three edges and the outputs take the fourth, where the
# neighbouring units' inputs are. The configuration, whose paths are
# false paths, shares an edge with the controls. The data unit's credit
# return joins the outputs, because the data unit sits on that side. The
# back end has a pin file of its own, which keeps clear of its macros.

proc sbt_block_pins { pattern } {
  set names {}
  foreach term [[ord::get_db_block] getBTerms] {
    if { [string match $pattern [$term getName]] } {
      lappend names [$term getName]
    }
  }
  return [lsort -dictionary $names]
}

# Lower half of a bus on one edge, upper half on another
proc sbt_split_bus { pattern first_edge second_edge } {
  set names [sbt_block_pins $pattern]
  set half [expr {[llength $names] / 2}]
  set_io_pin_constraint -pin_names [lrange $names 0 [expr {$half - 1}]] -region $first_edge:*
  set_io_pin_constraint -pin_names [lrange $names $half end] -region $second_edge:*
}

if { [[ord::get_db_block] getName] eq "sbt_frontend" } {
  set_io_pin_constraint -pin_names {rt_start* rt_valid* rt_count* rt_size* rt_kind* rt_taken*
    mr_valid* mr_block* mr_offset* mr_store*} -region left:*
  set_io_pin_constraint -pin_names {rt_target* rt_priv* rt_context* rt_cause*} -region bottom:*
  sbt_split_bus {mr_addr*} left bottom
  set_io_pin_constraint -pin_names {cfg_* time_count* hart_enable fabric_reset fifo_free* evq_take
    bq_take clk_core rst_core_n} -region top:*
  set_io_pin_constraint -pin_names {dq_take*} -region right:*
}
set_io_pin_constraint -direction output -region right:*
