override SBT_UNIT := top2
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# BLOCK GDS
# A block taken from its committed abstract has no GDS in the build folder.
# Its GDS is dropped from the merge and its cell is allowed to stay empty,
# because the merge would otherwise stop on the missing file. The block's
# own run signs it off, and the saved parent set names the empty cells.
SBT_BLOCK_GDS = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(FLOW_VARIANT)/6_final.gds
SBT_EMPTY_BLOCKS = $(foreach block,$(BLOCKS),$(if $(wildcard $(call SBT_BLOCK_GDS,$(block))),,$(block)))
override ADDITIONAL_GDS := $(wildcard $(foreach block,$(BLOCKS),$(call SBT_BLOCK_GDS,$(block))))
export GDS_ALLOW_EMPTY = fake.*$(subst $() |,|,$(foreach block,$(SBT_EMPTY_BLOCKS),|$(block)))
