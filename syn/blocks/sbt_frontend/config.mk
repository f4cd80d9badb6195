# The parent's unit name reaches this config on the command line, so the
# block's own name must override it.
override SBT_UNIT := enc_front
include $(dir $(lastword $(MAKEFILE_LIST)))../block_common.mk

# HOLD REPAIR
# The timebase flops take the time straight from boundary inputs, and
# routing took up to 2.4 ps of hold slack there after repair to 0, so hold
# is repaired to 20 ps before routing.
export HOLD_SLACK_MARGIN = 20
