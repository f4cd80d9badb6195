override SBT_UNIT := top2
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk
