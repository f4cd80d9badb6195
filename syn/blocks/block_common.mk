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
# At 45% utilization and a placement density of 0.60 the back end failed
# global routing on M2 and M3 near its edges, where a thousand boundary
# pins meet the hold buffers of their input flops, so the blocks get a
# larger die and a lower density.
export CORE_UTILIZATION = 30
export PLACE_DENSITY = 0.50

# HOLD REPAIR
# The first attempts stopped in the clock tree step when hold repair
# reached the flow's buffer limit with over a thousand boundary inputs
# still short of hold. The hook raises that limit for the two steps that
# repair timing after the clock tree; see the hook for the reason.
export PRE_CTS_TCL = $(SBT_BLOCK_DIR)hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SBT_BLOCK_DIR)hold_repair.tcl

# PINS
# With hold repair through, the front end's global routing overflowed
# beside the edge that held most of its inputs, so the pins get regions.
export PRE_IO_PLACEMENT_TCL = $(SBT_BLOCK_DIR)pin_regions.tcl

# ABSTRACT
# The flow's block rule names a typical model beside the LEF and reruns
# until it exists, so the abstract step adds a typical scene and the flow
# writes one. The parent reads only the slow and fast models.
ifneq ($(filter do-generate_abstract,$(MAKECMDGOALS)),)
  export CORNERS = WC BC typ
  export TYP_LIB_FILES = $(TC_NLDM_LIB_FILES) $(SBT_MACRO_LIBS)
endif
