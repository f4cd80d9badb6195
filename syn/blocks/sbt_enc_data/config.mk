# The parent's unit name reaches this config on the command line, so the
# block's own name must override it.
override SBT_UNIT := enc_data
include $(dir $(lastword $(MAKEFILE_LIST)))../block_common.mk

# FLOORPLAN OF THE DATA UNIT
# The twelve register files, eight of the data queue and four of the
# compressor's payloads, block M1 to M4, and the block routes only up to
# M5, so they stand in two rows along the top and bottom edges as in the
# back end. The front end's pushes enter on the
# left, and the compressor's packets leave on the right edge between the
# rows, towards the back end.
export CORE_UTILIZATION = 30
export SBT_MACRO_ROW_START = 0.25
export MACRO_PLACEMENT_TCL = $(SBT_BLOCK_DIR)macro_rows.tcl
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pins.tcl

# HOLD REPAIR
# The queue's write flops take their data straight from boundary inputs,
# so hold is repaired to 20 ps before routing, as in the other units.
export HOLD_SLACK_MARGIN = 20
