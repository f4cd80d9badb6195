# The parent's unit name reaches this config on the command line, so the
# block's own name must override it.
override SBT_UNIT := enc_back
include $(dir $(lastword $(MAKEFILE_LIST)))../block_common.mk

# FLOORPLAN OF THE BACK END
# Left to themselves, the macro placer put the sixteen register-file
# macros in a wall along the input edge, where the front end's thousand
# wires come in, and global routing overflowed there. The macros block
# M1 to M4, so they now go to the output side, inside a fence that ends
# a channel short of the right edge, whose seventy output pins need only
# a few tracks. The die grows to 30% so the inputs have more room.
# The fence is in microns of the die that 30% gives, about 180 um square.
export CORE_UTILIZATION = 30
export RTLMP_FENCE_LX = 100
export RTLMP_FENCE_LY = 4
export RTLMP_FENCE_UX = 172
export RTLMP_FENCE_UY = 174
