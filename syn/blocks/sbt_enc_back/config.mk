# The parent's unit name reaches this config on the command line, so the
# block's own name must override it.
override SBT_UNIT := enc_back
include $(dir $(lastword $(MAKEFILE_LIST)))../block_common.mk
