override SBT_UNIT := top2
include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

# BLOCK GDS
# A block is reused only from its own finished run in this build folder,
# which leaves the block's GDS beside its abstract, and the flow's block
# rule adds that GDS to the merge. GDS_ALLOW_EMPTY keeps to the macros of
# the main config, so a block without its GDS stops the merge instead of
# leaving its cell empty.
