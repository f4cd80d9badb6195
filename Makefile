BUILD_DIR := build
PYTHON ?= python3
VERILATOR ?= verilator
VERILATOR_COVERAGE ?= verilator_coverage
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
JOBS ?= 2

export BUILD_DIR PYTHON VERILATOR JOBS

.DEFAULT_GOAL := help

# SHIPPED BUILDS
TOP := sbt_top
SIM_LIST := rtl/sbt_top.f
SYN_LIST := rtl/sbt_top_syn.f
MACRO_BLACKBOXES := syn/sbt_macros_bb.v
BUILDS := h8 h2
h8_PARAMS := NUM_HARTS=8 BUF_BYTES=65536
h2_PARAMS := NUM_HARTS=2 BUF_BYTES=16384

# FRAGMENTS
# A missing fragment leaves a stub that fails the targets it would have
# defined, so that a partial checkout never passes them silently.
UNIT_NAMES := $(sort bmap packer addr funnel \
  $(patsubst dv/unit/%/unit.mk,%,$(wildcard dv/unit/*/unit.mk)))
UNIT_TARGETS := $(addprefix unit-,$(UNIT_NAMES))

define fragment
ifneq ($$(wildcard $(1)),)
include $(1)
else
$(2):
	@echo "error: $(1) is missing, so $$@ cannot run" >&2; exit 1
endif
endef

$(eval $(call fragment,model/model.mk,model-test stats))
$(foreach unit,$(UNIT_NAMES),$(eval $(call fragment,dv/unit/$(unit)/unit.mk,unit-$(unit))))
$(eval $(call fragment,dv/tb/tests.mk,tb-run tb-ci))
$(eval $(call fragment,dv/progs.mk,progs commits))
$(eval $(call fragment,formal/formal.mk,formal-fifo))

FORMAL_ALL := $(sort formal-fifo $(FORMAL_TARGETS) \
  $(shell sed -n 's/^\(formal-[A-Za-z0-9_-]*\)[ \t]*:.*/\1/p' formal/formal.mk 2>/dev/null))

.PHONY: help ci lint test elab formal mutants mutants-ci coverage cells format format-check FORCE \
  synth pnr flow-home clean $(UNIT_TARGETS) $(FORMAL_ALL)

help:
	@echo "make ci          lint, test, elab and the mutants of MUTANT_UNITS"
	@echo "make lint        Verilator -Wall and slang on every shipped build, Verible format check"
	@echo "make test        model, unit and top-level tests"
	@echo "make test TEST=name SEED=n   one top-level test"
	@echo "make elab        Yosys elaboration check of the synthesis file list"
	@echo "make formal      every formal-* target"
	@echo "make mutants     every mutant of dv/mutants/mutants.csv"
	@echo "make coverage    line and branch coverage of rtl/ over the top-level tests"
	@echo "make synth       full-size synthesis and timing (needs FLOW_HOME)"
	@echo "make pnr         layout of one encoder, then of the fabric side (needs FLOW_HOME)"
	@echo "make cells       generic Yosys cell count of each encoder unit"
	@echo "make format      Verible formatting of rtl/ and dv/ in place"

# CI
CI_STEPS := lint test elab mutants-ci
CI_JOBS ?= 3

ci:
	@mkdir -p $(BUILD_DIR)
	@rm -f $(BUILD_DIR)/ci_summary.txt
	@failed=0; \
	for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  if $(MAKE) --no-print-directory -k -j$(CI_JOBS) $$step; then result=pass; else result=FAIL; failed=1; fi; \
	  printf '%-12s %-5s %5d s\n' $$step $$result $$(( $$(date +%s) - start )) >> $(BUILD_DIR)/ci_summary.txt; \
	done; \
	echo "ci summary:"; cat $(BUILD_DIR)/ci_summary.txt; \
	exit $$failed

rtl/%.f:
	@echo "error: file list $@ is missing" >&2; exit 1

# LINT
LINT_DIR := $(BUILD_DIR)/lint
VERILATOR_WAIVERS := $(wildcard lint/waivers.vlt)
SLANG_WAIVERS := $(wildcard lint/waivers_slang.toml)
VERILATOR_LINT_FLAGS := --lint-only -Wall +1364-2005ext+v --top-module $(TOP)
SLANG_LINT_FLAGS := --top $(TOP) -Wextra -Wconversion -Werror --error-limit=0 \
  --map-keyword-version '1364-2005+.../*.v' $(addprefix --waiver-file ,$(SLANG_WAIVERS))

lint: $(addprefix lint-,$(BUILDS)) format-check

lint-%: $(SIM_LIST)
	@mkdir -p $(LINT_DIR)
	$(VERILATOR) $(VERILATOR_LINT_FLAGS) $(addprefix -G,$($*_PARAMS)) \
	  $(VERILATOR_WAIVERS) -f $(SIM_LIST) > $(LINT_DIR)/verilator_$*.log 2>&1 \
	  || { cat $(LINT_DIR)/verilator_$*.log; exit 1; }
	$(SLANG) $(SLANG_LINT_FLAGS) $(addprefix -G ,$($*_PARAMS)) \
	  -f $(SIM_LIST) > $(LINT_DIR)/slang_$*.log 2>&1 \
	  || { cat $(LINT_DIR)/slang_$*.log; exit 1; }
	@echo "lint $*: no warnings from Verilator or slang"

# ELABORATION
# check -assert fails on combinational loops, undriven and multiply driven
# nets. Latches are dumped from the flattened netlist and rejected by the
# select assertion and by the cell count in stat. opt_clean runs first
# because a loop variable of a combinational block can leave a latch that
# drives nothing.
ELAB_DIR := $(BUILD_DIR)/elab
ELAB_LATCHES := t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr
ELAB_COMMANDS = \
  read_slang $(MACRO_BLACKBOXES) -f $(SYN_LIST) --top $(TOP) $(addprefix -G ,$($*_PARAMS)); \
  hierarchy -check -top $(TOP); \
  proc; \
  flatten; \
  opt_clean; \
  tee -q -o $(ELAB_DIR)/latches_$*.il dump $(ELAB_LATCHES); \
  select -assert-none $(ELAB_LATCHES); \
  check -assert; \
  tee -q -o $(ELAB_DIR)/stat_$*.txt stat

elab: $(addprefix elab-,$(BUILDS))

elab-%: $(SYN_LIST) $(MACRO_BLACKBOXES)
	@mkdir -p $(ELAB_DIR)
	@rm -f $(ELAB_DIR)/latches_$*.il $(ELAB_DIR)/stat_$*.txt
	$(YOSYS) -q -l $(ELAB_DIR)/yosys_$*.log -p '$(ELAB_COMMANDS)' \
	  || { grep -E 'Warning|ERROR' $(ELAB_DIR)/yosys_$*.log; \
	       grep -E 'src|connect .Q' $(ELAB_DIR)/latches_$*.il 2>/dev/null | sort -u; exit 1; }
	@if grep -q -E '[$$](dlatch|adlatch|dlatchsr|sr)\b' $(ELAB_DIR)/stat_$*.txt; then \
	  echo "elab $*: latch cells in the netlist" >&2; exit 1; fi
	@echo "elab $*: no latch, loop, undriven or multiply driven net"

# TESTS
# The model's round trips and the testbenches read the programs and their
# commit logs.
model-test tb-ci tb-run: | commits

ifdef TEST
test: tb-run
else
test: commits model-test $(UNIT_TARGETS) tb-ci
endif

# FORMAL
formal: $(FORMAL_ALL)

# MUTANTS
MUTANT_TABLE := dv/mutants/mutants.csv
MUTANT_UNITS ?= bmap packer addr axi queues funnel ras former jtc encoder
MUTANT_JOBS ?= 6

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --table $(MUTANT_TABLE)

mutants-ci:
ifeq ($(strip $(MUTANT_UNITS)),)
	@echo "mutants-ci: skipped, MUTANT_UNITS lists no unit whose own tests pass yet"
else
	$(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --table $(MUTANT_TABLE) $(addprefix --unit ,$(MUTANT_UNITS))
endif

# COVERAGE
# dv/tb/tests.mk builds the testbench with COVERAGE_FLAGS when COVERAGE=1 and
# writes one data file per test into COVERAGE_DATA. The macro simulation
# models in rtl/lib/sim are left out because they are never synthesized.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_MIN ?= 90
COVERAGE_WAIVERS := $(wildcard dv/coverage_waivers.csv)

coverage:
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)/data
	$(MAKE) --no-print-directory tb-ci COVERAGE=1 \
	  COVERAGE_FLAGS='--coverage-line --coverage-user' \
	  COVERAGE_DATA=$(abspath $(COVERAGE_DIR)/data)
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/data/*.dat
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat
	$(PYTHON) scripts/coverage_report.py --root rtl/ --exclude rtl/lib/sim/ --min $(COVERAGE_MIN) \
	  $(addprefix --waivers ,$(COVERAGE_WAIVERS)) $(COVERAGE_DIR)/merged.dat \
	  > $(COVERAGE_DIR)/summary.txt; status=$$?; cat $(COVERAGE_DIR)/summary.txt; exit $$status

# FORMATTING
FORMAT_FILES = $(shell find rtl dv -type f \( -name '*.v' -o -name '*.vh' -o -name '*.sv' \
  -o -name '*.svh' \) 2>/dev/null | sort)

format:
	$(VERIBLE_FORMAT) --inplace $(FORMAT_FILES)

format-check:
	$(VERIBLE_FORMAT) --inplace --verify $(FORMAT_FILES)

# UNIT SIZES
# A quick generic count of each encoder unit, synthesized as its own top
# with the macros as blackboxes. make synth-encoder gives the ASAP7 figure
# of each unit, which is roughly twice this count.
CELL_DIR := $(BUILD_DIR)/cells
CELL_LIST := rtl/sbt_encoder.f
CELL_MODULES ?= sbt_ingress sbt_sync sbt_sync_count sbt_ras sbt_bmap sbt_evq sbt_bq sbt_frontend \
  sbt_addr sbt_jtc sbt_former sbt_packer sbt_backend sbt_encoder

cells: $(addprefix $(CELL_DIR)/,$(addsuffix .txt,$(CELL_MODULES)))
	@for m in $(CELL_MODULES); do \
	  printf '%-16s %8s\n' $$m $$(sed -n 's/^ *\([0-9][0-9]*\) *cells$$/\1/p' $(CELL_DIR)/$$m.txt | tail -1); \
	done

$(CELL_DIR)/%.txt: $(CELL_LIST) $(MACRO_BLACKBOXES) FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@$(YOSYS) -q -l $(CELL_DIR)/$*.log \
	  -p 'read_slang $(MACRO_BLACKBOXES) -f $(CELL_LIST) --top $*; synth -top $* -noabc; tee -q -o $@ stat' \
	  > /dev/null 2>&1 \
	  || { tail -5 $(CELL_DIR)/$*.log; echo "error: $* did not synthesize" >&2; exit 1; }

FORCE:

# SYNTHESIS AND LAYOUT
FLOW_MAKE = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(BUILD_DIR)/syn) NUM_CORES=$(JOBS)

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set (OpenROAD-flow-scripts flow folder)" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "error: no Makefile in FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }

SYN_DIR := $(BUILD_DIR)/syn
SYN_LOGS := $(SYN_DIR)/logs/asap7/sbt
FLOW_CHECK = rm -f $(SYN_DIR)/$(1)_$(2).txt; \
  $(FLOW_MAKE) SBT_UNIT=$(1) SBT_STAGE=$(2) SBT_REPORT=$(abspath $(SYN_DIR)/$(1)_$(2).txt) \
  run RUN_SCRIPT=$(abspath syn/check.tcl) > $(SYN_DIR)/$(1)_$(2).log 2>&1; \
  status=$$?; cat $(SYN_DIR)/$(1)_$(2).txt || { tail -20 $(SYN_DIR)/$(1)_$(2).log; status=1; }; \
  exit $$status

# Wall time and peak memory of each flow step, from the flow's own logs.
FLOW_TIMES = for log in $(addprefix $(SYN_LOGS)/,$(1)); do \
  printf '%-40s %s\n' "$${log\#$(SYN_LOGS)/}" "$$(grep -h '^Elapsed time' $$log | tail -1)"; done

# The encoder is mapped once, flattened, and the shell is the block with
# sbt_encoder as a blackbox. OpenROAD cannot link the shell alone, so it
# stops at its netlist, and top links the two netlists into the full-size
# design, which is timed with all eight encoders in place.
synth: flow-home
	$(FLOW_MAKE) SBT_UNIT=encoder_flat synth
	$(FLOW_MAKE) SBT_UNIT=shell $(abspath $(SYN_DIR)/results/asap7/sbt/shell/1_2_yosys.v)
	$(FLOW_MAKE) SBT_UNIT=top synth
	@$(call FLOW_TIMES,encoder_flat/1_*.log shell/1_?_*.log top/1_*.log)
	@$(call FLOW_CHECK,top,synth)

# The encoder's unit sizes come from the netlist with its units kept and
# its timing from the flattened one.
synth-encoder: flow-home
	$(FLOW_MAKE) SBT_UNIT=encoder synth
	$(FLOW_MAKE) SBT_UNIT=encoder_flat synth
	@$(call FLOW_TIMES,encoder/1_*.log encoder_flat/1_*.log)
	@($(call FLOW_CHECK,encoder,synth)); sizes=$$?; \
	  ($(call FLOW_CHECK,encoder_flat,synth)) && exit $$sizes

# One unit alone, for a quicker timing figure than the full size.
synth-%: flow-home
	$(FLOW_MAKE) SBT_UNIT=$* synth
	@$(call FLOW_TIMES,$*/1_*.log)
	@$(call FLOW_CHECK,$*,synth)

# The encoder is laid out flattened, from the netlist that make synth
# times, because the kept unit boundaries lengthen its paths.
PNR_UNITS := encoder_flat fabric

pnr: $(addprefix pnr-,$(PNR_UNITS))

pnr-%: flow-home
	$(FLOW_MAKE) SBT_UNIT=$*
	$(call FLOW_CHECK,$*,final)

clean:
	rm -rf $(BUILD_DIR)
