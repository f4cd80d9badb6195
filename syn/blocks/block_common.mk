SBT_BLOCK_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
include $(SBT_BLOCK_DIR)../config.mk

# NAMES THE PARENT LOOKS FOR
export DESIGN_NICKNAME = sbt_$(DESIGN_NAME)
export FLOW_VARIANT = top2

# LAYOUT
# M6 and M7 stay free for the parent's power stripes and wires over the
# block, so the block routes up to M5 and has its supply pins there.
export MAX_ROUTING_LAYER = M5
export PDN_TCL = $(SBT_BLOCK_DIR)block_pdn.tcl

# FLOORPLAN
# The blocks keep a low utilization, because a thousand boundary pins meet
# their first flops along the edges.
export CORE_UTILIZATION = 35
export PLACE_DENSITY = 0.55

# PINS
# The front end's outputs face the back end's inputs, and the retire
# buses, the queue pushes and the configuration are spread over the other
# edges, so that no edge takes most of a block's inputs.
export PRE_IO_PLACEMENT_TCL = $(SBT_BLOCK_DIR)pin_regions.tcl

# MACRO ROWS
# A block with register files places them in two rows, and its pin file
# finds the edge stretches that the rows leave free with this script.
export SBT_MACRO_EDGES_TCL = $(SBT_BLOCK_DIR)macro_edges.tcl

# ABSTRACT
# The flow's block rule names a typical model beside the LEF and reruns
# until it exists, so the abstract step adds a typical scene and the flow
# writes one. The parent reads only the slow and fast models.
ifneq ($(filter do-generate_abstract,$(MAKECMDGOALS)),)
  export CORNERS = WC BC typ
  export TYP_LIB_FILES = $(TC_NLDM_LIB_FILES) $(SBT_MACRO_LIBS)
endif
