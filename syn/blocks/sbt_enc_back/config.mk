# The parent's unit name reaches this config on the command line, so the
# block's own name must override it.
override SBT_UNIT := enc_back
include $(dir $(lastword $(MAKEFILE_LIST)))../block_common.mk

# FLOORPLAN OF THE BACK END
# Left to the macro placer, the sixteen register-file macros stood in a
# wall along the input edge, where the front end's thousand wires come
# in, and global routing overflowed there. The macros block M1 to M4, so
# they are placed by hand on the output side, and the die grows to 30%.
export CORE_UTILIZATION = 30
export MACRO_PLACEMENT_TCL = $(dir $(DESIGN_CONFIG))macros.tcl
