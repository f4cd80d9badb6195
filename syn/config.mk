SBT_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# UNIT SELECTION
# top is the full-size block for make synth. encoder and fabric are the
# layout units of make pnr, both taken from the two-hart build.
export SBT_UNIT ?= top
SBT_FABRIC_TOP ?= sbt_fabric

ifeq ($(SBT_UNIT),top)
  export DESIGN_NAME = sbt_top
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_top_syn.f
  export VERILOG_TOP_PARAMS = NUM_HARTS 8 BUF_BYTES 65536
  export CORE_UTILIZATION = 35
  # One encoder alone maps to about 300,000 cells, so the eight copies are
  # kept as one module and mapped once.
  export SYNTH_HIERARCHICAL = 1
  export SYNTH_MINIMUM_KEEP_SIZE = 20000
else ifeq ($(SBT_UNIT),encoder)
  export DESIGN_NAME = sbt_encoder
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_encoder.f
  export CORE_UTILIZATION = 45
else ifeq ($(SBT_UNIT),fabric)
  export DESIGN_NAME = $(SBT_FABRIC_TOP)
  SBT_FILE_LIST = $(SBT_ROOT)/rtl/sbt_top_syn.f
  export VERILOG_TOP_PARAMS = NUM_HARTS 2 BUF_BYTES 16384
  export CORE_UTILIZATION = 30
else
  $(error SBT_UNIT must be top, encoder or fabric)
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
export ADDER_MAP_FILE :=

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x128.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60
