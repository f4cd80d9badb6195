# The parent's unit name reaches this config on the command line, so the
# block's own name must override it.
override SBT_UNIT := enc_back
include $(dir $(lastword $(MAKEFILE_LIST)))../block_common.mk

# FLOORPLAN OF THE BACK END
# The sixteen register files block M1 to M4, and the block routes only up
# to M5, so no horizontal wire crosses a macro. They stand in two rows
# along the top and bottom edges, which leaves the middle band to the
# logic and to the wires towards the outputs on the right edge. The macro
# placer's own placement built a wall along the input edge instead.
export CORE_UTILIZATION = 30
export SBT_MACRO_ROW_START = 0.25
export MACRO_PLACEMENT_TCL = $(SBT_BLOCK_DIR)macro_rows.tcl
export PRE_IO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))pins.tcl

# HOLD REPAIR
# The branch queue's push flops take their data straight from boundary
# inputs and see their clock up to 13 ps after the reference pin, and
# routing took up to 7.5 ps of hold slack there after repair to 0, so hold
# is repaired to 20 ps before routing.
export HOLD_SLACK_MARGIN = 20
