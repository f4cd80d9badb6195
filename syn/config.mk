SBT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# UNIT SELECTION
# encoder is one hart's encoder with its units kept as modules, for the
# size of each unit. encoder_flat is the same encoder flattened, for its
# timing, because ABC cannot optimize across a kept boundary. shell is the
# full-size block with sbt_encoder as a blackbox, and top joins the
# encoder_flat and shell netlists into the full-size design for make synth.
# enc_front, enc_data and enc_back are the encoder's three layout units,
# each timed with the boundary delays of the SDC. fabric is the fabric side of the
# two-hart build. top2 is the two-hart build itself, with the three encoder
# units of each hart as hardened blocks. It and its blocks are built from
# the configs under blocks/, which the flow's block rule expects beside
# the parent's config.
export SBT_UNIT ?= top
SBT_FABRIC_TOP ?= sbt_fabric
SBT_ENCODER_UNITS = sbt_frontend sbt_ingress sbt_filter sbt_sync sbt_sync_count sbt_ras sbt_bmap \
  sbt_items sbt_evq sbt_bq sbt_enc_data sbt_dq sbt_dcmp sbt_backend sbt_addr sbt_jtc sbt_former \
  sbt_packer

ifeq ($(SBT_UNIT),enc_front)
  export DESIGN_NAME = sbt_frontend
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_encoder.f
  export CORE_UTILIZATION = 45
else ifeq ($(SBT_UNIT),enc_back)
  export DESIGN_NAME = sbt_enc_back
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_encoder.f
  export CORE_UTILIZATION = 45
else ifeq ($(SBT_UNIT),enc_data)
  export DESIGN_NAME = sbt_enc_data
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_encoder.f
  export CORE_UTILIZATION = 45
else ifneq ($(filter encoder encoder_flat,$(SBT_UNIT)),)
  export DESIGN_NAME = sbt_encoder
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_encoder.f
  export CORE_UTILIZATION = 45
  ifeq ($(SBT_UNIT),encoder)
    export SYNTH_KEEP_MODULES = $(SBT_ENCODER_UNITS)
  endif
else ifeq ($(SBT_UNIT),shell)
  export DESIGN_NAME = sbt_top
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_top_syn.f
  export VERILOG_TOP_PARAMS = NUM_HARTS 8 BUF_BYTES 65536
  export SYNTH_BLACKBOXES = sbt_encoder
else ifeq ($(SBT_UNIT),top)
  # sbt_encoder has no parameters, so the encoder netlist is mapped once and
  # the shell instantiates it eight times.
  export DESIGN_NAME = sbt_top
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_top_syn.f
  export VERILOG_TOP_PARAMS = NUM_HARTS 8 BUF_BYTES 65536
  export SYNTH_NETLIST_FILES = $(foreach unit,encoder_flat shell,$(WORK_HOME)/results/asap7/sbt/$(unit)/1_2_yosys.v)
  $(foreach netlist,$(SYNTH_NETLIST_FILES),$(if $(wildcard $(netlist)),,$(error $(netlist) is missing)))
else ifeq ($(SBT_UNIT),fabric)
  export DESIGN_NAME = $(SBT_FABRIC_TOP)
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_top_syn.f
  export VERILOG_TOP_PARAMS = NUM_HARTS 2 BUF_BYTES 16384
  export CORE_UTILIZATION = 30
  # The FIFO register files take their write data straight from boundary
  # ports and see their clock later than the flops, and routing took up to
  # 7.3 ps of hold slack at their pins at the fast corner, so hold is
  # repaired to 20 ps before routing.
  export HOLD_SLACK_MARGIN = 20
else ifeq ($(SBT_UNIT),top2)
  export DESIGN_NAME = sbt_top
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_top_syn.f
  export VERILOG_TOP_PARAMS = NUM_HARTS 2 BUF_BYTES 16384
  export CORE_UTILIZATION = 30
  BLOCKS = sbt_frontend sbt_enc_data sbt_enc_back
  export SYNTH_BLACKBOXES = $(BLOCKS)
  export PDN_TCL = $(SBT_ROOT)/syn/blocks/top_pdn.tcl
  $(foreach block,$(BLOCKS),$(if $(wildcard $(dir $(DESIGN_CONFIG))$(block)/config.mk),,\
    $(error top2 needs $(dir $(DESIGN_CONFIG))$(block)/config.mk, so build it from blocks/config.mk)))
else
  $(error SBT_UNIT must be enc_front, enc_data, enc_back, encoder, encoder_flat, shell, top, fabric or top2)
endif

export PLATFORM = asap7
export DESIGN_NICKNAME = sbt
export FLOW_VARIANT = $(SBT_UNIT)

# SOURCES
# Paths in the file lists are relative to the repository root.
SBT_LIST_LINES = $(shell sed -e 's://.*::' -e 's:#.*::' $(SBT_FILE_LIST))
export VERILOG_FILES = $(addprefix $(SBT_ROOT)/,$(filter-out +% -%,$(SBT_LIST_LINES)))
export VERILOG_INCLUDE_DIRS = $(addprefix $(SBT_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(SBT_LIST_LINES))))
export SDC_FILE = $(SBT_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_CANONICALIZE_TCL = $(SBT_ROOT)/syn/canonicalize.tcl
export ADDER_MAP_FILE :=

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x128.lef
SBT_MACRO_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export ADDITIONAL_LIBS = $(SBT_MACRO_LIBS)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(SBT_MACRO_LIBS) $(SBT_BLOCK_LIBS_WC)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(SBT_MACRO_LIBS) $(SBT_BLOCK_LIBS_BC)

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# HARDENED BLOCKS
# The flow would add each block's typical model to every corner's list.
# That list is emptied instead, so each corner reads the block's own model
# for that corner. Synthesis reads no block model, because slang would
# hand the include files' localparams to a Liberty cell as parameters,
# which the hierarchy check refuses, so the blocks are blackboxed from
# their RTL instead. The flow's block rule makes each block's LEF and
# both models before the parent's netlist is first loaded.
ifneq ($(BLOCKS),)
  SBT_BLOCK_RESULTS = $(WORK_HOME)/results/$(PLATFORM)/$(DESIGN_NICKNAME)_$(1)/$(FLOW_VARIANT)/$(1)
  SBT_BLOCK_LIBS_WC = $(foreach block,$(BLOCKS),$(call SBT_BLOCK_RESULTS,$(block))_WC.lib)
  SBT_BLOCK_LIBS_BC = $(foreach block,$(BLOCKS),$(call SBT_BLOCK_RESULTS,$(block))_BC.lib)
  override BLOCK_TYP_LIBS :=
endif
