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

.PHONY: help ci lint lint-registers test elab formal mutants mutants-ci coverage cells format format-check FORCE \
  synth synth-units pnr flow-home clean $(UNIT_TARGETS) $(FORMAL_ALL)

help:
	@echo "make ci             lint, test, elab, coverage, formal and every mutant row"
	@echo "make lint           Verilator -Wall and slang on every shipped build, Verible format check"
	@echo "make format-check   the Verible format check alone"
	@echo "make format         Verible formatting of rtl/ and dv/ in place"
	@echo "make test           model, unit and top-level tests, or one top-level test with TEST=name SEED=n"
	@echo "make model-test     the reference model's own tests"
	@echo "make unit-NAME      one unit bench: $(UNIT_NAMES)"
	@echo "make progs          the replay programs, built into build/prog/"
	@echo "make commits        Spike commit logs of the replay programs, installing Spike on first use"
	@echo "make stats          bits per retired instruction of the measured programs"
	@echo "make elab           Yosys elaboration check of the synthesis file list"
	@echo "make formal         every formal-* target"
	@echo "make formal-NAME    one proof, for example formal-fifo or formal-funnel"
	@echo "make mutants        every mutant of dv/mutants/mutants.csv"
	@echo "make coverage       line, branch and cover point coverage over the CI list"
	@echo "make cells          generic Yosys cell count of each encoder unit"
	@echo "make synth          full-size synthesis and timing (needs FLOW_HOME)"
	@echo "make synth-encoder  one encoder mapped with its units kept and flattened (needs FLOW_HOME)"
	@echo "make synth-units    synthesis and timing of the three encoder layout units (needs FLOW_HOME)"
	@echo "make synth-UNIT     synthesis and timing of one unit: enc_front, enc_data, enc_back or fabric (needs FLOW_HOME)"
	@echo "make pnr            layout of the two-hart build unit by unit: enc_back, enc_front, enc_data, fabric (needs FLOW_HOME)"
	@echo "make pnr-UNIT       layout of one unit alone: enc_front, enc_data, enc_back or fabric (needs FLOW_HOME)"
	@echo "make pnr-top2       the two-hart build joined through BLOCKS, reusing finished unit runs of the same hash (needs FLOW_HOME)"
	@echo "make pnr-link       two-hart build through the parent's floorplan, a quick link check (needs FLOW_HOME)"
	@echo "make pnr-check      sign-off check of UNIT at STAGE (final unless given), also of a stopped run (needs FLOW_HOME)"
	@echo "make pnr-report     sign-off table of the units of make pnr from the build folder, no flow needed"
	@echo "make gls            gate-level replays of the encoder units and the fabric in Icarus, routed where laid out (needs FLOW_HOME)"
	@echo "make gls-RUN        one gate-level run: gls-encoder-sv48, gls-encoder-sv39, gls-encoder-data, gls-fabric-buffer or gls-fabric-axi (needs FLOW_HOME)"
	@echo "make clean          remove build/"

# CI
# Every step runs under one job server with a slot for each core, each into
# its own log, and no tool below it starts jobs beyond the slots it holds.
# Coverage waits for test, and the mutants wait for the unit tests, whose
# results are their baselines. The test step builds each bench once, with
# coverage counters, and the coverage step only merges the data that the
# test step wrote. Make hands out the first slots in the order of
# CI_STEPS, so the longest chains come first.
CI_STEPS := formal test units mutants-ci elab lint coverage
CI_CORES := $(shell nproc 2>/dev/null || echo 2)
CI_JOBS ?= $(CI_CORES)
CI_DIR := $(BUILD_DIR)/ci
CI_RESULTS := $(CI_DIR)/results
# Unit benches are built on one slot each and without optimization. Their
# runs take a second or less, and gcc spends most of an -Os build on the
# bench's own test code. The make command line carries the flags into the
# makefile that Verilator writes. The mutant copies are built the same way,
# so that the unit tests' results can stand in for their unchanged runs.
UNIT_BUILD_ARGS := JOBS=1 OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
CI_TARGET_test := ci-test
CI_TARGET_units := ci-units
CI_TARGET_coverage := coverage-report
CI_ARGS_test := COVERAGE=1
CI_ARGS_units := $(UNIT_BUILD_ARGS)
CI_ARGS_formal := FORMAL_EQY_JOBS=1
CI_ARGS_mutants-ci := MUTANT_BASELINES=$(abspath $(CI_RESULTS)) MUTANT_MAKE_ARGS='$(UNIT_BUILD_ARGS)'
CI_AFTER_coverage := test
CI_AFTER_mutants-ci := units
# The mutants are off the longest path, so they yield the processor to the
# proofs and the bench builds whenever a tool runs more threads than slots.
CI_NICE_mutants-ci := nice -n 10
# The mutant step's line in the summary carries the runner's counts.
CI_NOTE_mutants-ci = sed -n 's/^mutants: //p' $(CI_DIR)/mutants-ci.log | tail -1

# COMPILER CACHE
# Every Verilator build compiles through ccache when it is installed, into
# the build folder. Paths are hashed relative to the checkout, so a mutant
# copy, which inherits these settings, reuses the checkout's objects and
# compiles only the files that its fault changed.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD_DIR))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := true
export CCACHE_SLOPPINESS ?= pch_defines,time_macros
endif
# A unit bench built on one job is otherwise a single translation unit. The
# DFG pass renumbers its temporaries after almost any change, and they sit
# in the class header that every file of the bench includes.
UNIT_CACHE_FLAGS := --output-groups 0 -fno-dfg

ci:
	@rm -rf $(CI_DIR)
	@mkdir -p $(CI_DIR)
	@rm -f $(BUILD_DIR)/ci_summary.txt
	@start=$$(date +%s); load=$$(cut -d' ' -f1 /proc/loadavg); \
	$(MAKE) --no-print-directory -k -j$(CI_JOBS) $(addprefix ci-step-,$(CI_STEPS)); \
	for step in $(CI_STEPS); do \
	  cat $(CI_DIR)/$$step.time 2>/dev/null || printf '%-12s %-5s %5s\n' $$step FAIL - ; \
	done > $(BUILD_DIR)/ci_summary.txt; \
	cpu=$$(cat $(CI_DIR)/*.time 2>/dev/null | awk '{ sum += $$5 } END { print sum + 0 }'); \
	printf '%-12s %-5s %5d s %6d s cpu\n' total - $$(( $$(date +%s) - start )) $$cpu >> $(BUILD_DIR)/ci_summary.txt; \
	echo "ci summary (one job server of $(CI_JOBS) slots on $(CI_CORES) cores, load average $$load at the start):"; \
	cat $(BUILD_DIR)/ci_summary.txt; \
	! grep -q -E '^[a-z-]+ +FAIL' $(BUILD_DIR)/ci_summary.txt

$(foreach step,$(CI_STEPS),$(foreach after,$(CI_AFTER_$(step)),$(eval ci-step-$(step): ci-step-$(after))))

# A step that fails prints the end of its log. Its later steps still run,
# and the summary lists each with its wall time and the processor time
# (user and system) of everything it ran.
ci-step-%:
	@echo "ci: $* started"
	@start=$$(date +%s); \
	if $(CI_NICE_$*) $(MAKE) --no-print-directory $(or $(CI_TARGET_$*),$*) $(CI_ARGS_$*) > $(CI_DIR)/$*.log 2>&1; \
	then result=pass; else result=FAIL; fi; \
	seconds=$$(( $$(date +%s) - start )); \
	times > $(CI_DIR)/$*.cpu; \
	cpu=$$(awk 'END { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
	  printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' $(CI_DIR)/$*.cpu); \
	note=$$($(or $(CI_NOTE_$*),true)); \
	printf '%-12s %-5s %5d s %6d s cpu%s\n' $* $$result $$seconds $$cpu "$${note:+  $$note}" > $(CI_DIR)/$*.time; \
	echo "ci: $* $$result in $$seconds s, $$cpu s cpu (log $(CI_DIR)/$*.log)"; \
	if [ $$result = FAIL ]; then tail -30 $(CI_DIR)/$*.log; fi

# UNIT TEST RESULTS
# Each unit test leaves unit_NAME.pass with its seconds, or unit_NAME.fail,
# and the mutant runner takes that as the baseline of the test.
.PHONY: ci-test ci-units

ci-test: commits tb-ci model-test

ci-units: $(addprefix ci-unit-,$(UNIT_NAMES))
	@failed=0; \
	for unit in $(UNIT_NAMES); do \
	  cat $(CI_RESULTS)/unit_$$unit.log; \
	  if [ -f $(CI_RESULTS)/unit_$$unit.pass ]; then echo "PASS: unit-$$unit"; \
	  else echo "FAIL: unit-$$unit"; failed=1; fi; \
	done; \
	exit $$failed

ci-unit-%:
	@mkdir -p $(CI_RESULTS)
	@rm -f $(CI_RESULTS)/unit_$*.pass $(CI_RESULTS)/unit_$*.fail
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory unit-$* > $(CI_RESULTS)/unit_$*.log 2>&1; \
	then echo $$(( $$(date +%s) - start )) > $(CI_RESULTS)/unit_$*.pass; \
	else touch $(CI_RESULTS)/unit_$*.fail; fi

rtl/%.f:
	@echo "error: file list $@ is missing" >&2; exit 1

# LINT
LINT_DIR := $(BUILD_DIR)/lint
VERILATOR_WAIVERS := $(wildcard lint/waivers.vlt)
SLANG_WAIVERS := $(wildcard lint/waivers_slang.toml)
VERILATOR_LINT_FLAGS := --lint-only -Wall +1364-2005ext+v --top-module $(TOP)
SLANG_LINT_FLAGS := --top $(TOP) -Wextra -Wconversion -Werror --error-limit=0 \
  --map-keyword-version '1364-2005+.../*.v' $(addprefix --waiver-file ,$(SLANG_WAIVERS))

lint: $(addprefix lint-,$(BUILDS)) format-check lint-registers

# The register header and include are generated from the CSV.
lint-registers:
	$(PYTHON) include/gen_regs.py --check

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
test: commits tb-ci model-test $(UNIT_TARGETS)
endif

# FORMAL
# The FIFO proof is the longest single job of CI, so it starts first.
formal: formal-fifo $(filter-out formal-fifo,$(FORMAL_ALL))

# MUTANTS
# The runner takes a slot of the job server for every copy beyond its first
# and runs at most MUTANT_JOBS copies at a time. In CI the unit tests'
# results stand in for the unchanged runs, so the runner makes only the
# baselines of tb-enc and of the tb-run tests.
MUTANT_TABLE := dv/mutants/mutants.csv
MUTANT_JOBS ?= $(CI_CORES)
MUTANT_MAKE_ARGS ?=
MUTANT_BASELINES ?=
MUTANT_RUN = $(PYTHON) scripts/mutants.py run --jobs $(MUTANT_JOBS) --table $(MUTANT_TABLE) \
  $(if $(MUTANT_BASELINES),--baseline-results $(MUTANT_BASELINES)) \
  $(if $(strip $(MUTANT_MAKE_ARGS)),--make-args $(MUTANT_MAKE_ARGS))

mutants mutants-ci:
	+$(MUTANT_RUN)

# COVERAGE
# dv/tb/tests.mk builds the benches with coverage counters when COVERAGE=1
# and writes one data file per run of the CI list into COVERAGE_DATA. The
# report fails when a run left no data, except a listed known failure.
# Points are left out only by a row of the waiver file, which gives the
# reason.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_DATA := $(abspath $(COVERAGE_DIR)/data)
COVERAGE_MIN ?= 90
COVERAGE_WAIVERS := dv/coverage_waivers.csv

.PHONY: coverage-report

coverage:
	$(MAKE) --no-print-directory tb-ci COVERAGE=1
	$(MAKE) --no-print-directory coverage-report

# The packer bench is the one place where a pad request meets a carry of
# more than 24 bytes with no beat offered, because the encoder's packer
# decides each FIFO word a cycle ahead. Its seeds run again with coverage
# counters and join the merge.
COVERAGE_UNIT_DATA = $(foreach seed,$(UNIT_PACKER_SEEDS),$(BUILD_DIR)/unit/packer_cov/seed_$(seed).dat)

.PHONY: coverage-unit-packer

coverage-unit-packer:
	@rm -f $(COVERAGE_UNIT_DATA)
	$(MAKE) --no-print-directory unit-packer UNIT_PACKER_COVERAGE=1 $(UNIT_BUILD_ARGS)

# A run listed as a known failure that ends in the simulation writes no
# counts, so it is left out of the merge and named. Any other run without
# counts fails the report.
COVERAGE_KNOWN_RUNS = $(shell awk 'NF >= 2 { print $$1 "_" $$2 }' $(TB_KNOWN))

coverage-report: coverage-unit-packer
	@rm -rf $(COVERAGE_DIR)/merged.dat $(COVERAGE_DIR)/annotated $(COVERAGE_DIR)/summary.txt \
	  $(COVERAGE_DIR)/runs.txt
	@mkdir -p $(COVERAGE_DIR)
	@missing=0; \
	for run in $(TB_CI_RUNS); do \
	  if test -s $(COVERAGE_DATA)/$$run.dat; then \
	    echo $(COVERAGE_DATA)/$$run.dat >> $(COVERAGE_DIR)/runs.txt; \
	  elif echo " $(COVERAGE_KNOWN_RUNS) " | grep -q " $$run "; then \
	    echo "NOT MERGED: no coverage data of $$run, a listed known failure"; \
	  else \
	    echo "FAIL: no coverage data of $$run"; missing=1; \
	  fi; \
	done; \
	for data in $(COVERAGE_UNIT_DATA); do \
	  test -s $$data || { echo "FAIL: no coverage data $$data"; missing=1; }; \
	done; \
	test -s $(COVERAGE_DIR)/runs.txt -a $$missing -eq 0
	$(VERILATOR_COVERAGE) --write $(COVERAGE_DIR)/merged.dat $$(cat $(COVERAGE_DIR)/runs.txt) \
	  $(COVERAGE_UNIT_DATA)
	$(VERILATOR_COVERAGE) --annotate $(COVERAGE_DIR)/annotated --annotate-min 1 \
	  $(COVERAGE_DIR)/merged.dat > /dev/null
	$(PYTHON) scripts/coverage_report.py --root rtl/ --min $(COVERAGE_MIN) \
	  --waivers $(COVERAGE_WAIVERS) --require-from dv/sva/sbt_range_cover_sva.sv $(COVERAGE_DIR)/merged.dat \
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
CELL_MODULES ?= sbt_ingress sbt_sync sbt_sync_count sbt_ras sbt_bmap sbt_items sbt_evq sbt_bq sbt_frontend \
  sbt_trim sbt_dq sbt_dcmp sbt_enc_data sbt_enc_back sbt_addr sbt_jtc sbt_former sbt_packer sbt_backend \
  sbt_encoder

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
# The detailed router builds and frees its workers batch by batch. Under
# glibc's allocator the freed pages stay with the process, and the back
# end's router passed 24 GiB in its second pass, so the detailed route
# runs with jemalloc preloaded where the system has it, which returns the
# pages between batches. No other step takes it: with jemalloc preloaded,
# OpenROAD's timing search on more than one thread ended on a segmentation
# fault in the full-size check, where it passed on one thread or under
# glibc's allocator.
LDCONFIG ?= ldconfig
FLOW_MALLOC ?= $(shell $(LDCONFIG) -p 2>/dev/null | awk '/libjemalloc\.so\.2 / { print $$NF; exit }')
FLOW_ROUTE_MALLOC = $(if $(FLOW_MALLOC),LD_PRELOAD=$(FLOW_MALLOC) )
# Every flow step takes as many threads as the machine has cores, unless
# FLOW_JOBS says otherwise.
FLOW_JOBS ?= $(CI_CORES)
# The flow's rules name some files that only an earlier step writes, with
# no rule of their own, so the flow runs one job at a time and stops at
# its first failure, whatever job slots or -k a calling make passes on.
FLOW_MAKE_WITH = $(MAKE) -j1 -S --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(BUILD_DIR)/syn) NUM_CORES=$(FLOW_JOBS)
FLOW_MAKE = $(call FLOW_MAKE_WITH,syn/config.mk)

flow-home:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set (OpenROAD-flow-scripts flow folder)" >&2; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "error: no Makefile in FLOW_HOME=$(FLOW_HOME)" >&2; exit 1; }

# A check takes the unit name, the stage and, for a unit with a config of
# its own, the flow command that selects it. A check that stops before its
# last line fails, whatever the exit status.
SYN_DIR := $(BUILD_DIR)/syn
SYN_LOGS := $(SYN_DIR)/logs/asap7/sbt
FLOW_CHECK = rm -f $(SYN_DIR)/$(1)_$(2).txt; \
  $(or $(3),$(FLOW_MAKE) SBT_UNIT=$(1)) SBT_STAGE=$(2) SBT_REPORT=$(abspath $(SYN_DIR)/$(1)_$(2).txt) \
  run RUN_SCRIPT=$(abspath syn/check.tcl) > $(SYN_DIR)/$(1)_$(2).log 2>&1; \
  status=$$?; cat $(SYN_DIR)/$(1)_$(2).txt || status=1; \
  grep -q '^sign-off checks passed' $(SYN_DIR)/$(1)_$(2).txt 2>/dev/null || status=1; \
  if [ $$status -ne 0 ]; then tail -20 $(SYN_DIR)/$(1)_$(2).log; fi; \
  exit $$status

# Wall time and peak memory of each flow step, from the flow's own logs.
FLOW_TIMES = for log in $(addprefix $(SYN_LOGS)/,$(1)); do \
  printf '%-40s %s\n' "$${log\#$(SYN_LOGS)/}" "$$(grep -h '^Elapsed time' $$log | tail -1)"; done

# The encoder is mapped once, flattened, and the shell is the block with
# sbt_encoder as a blackbox. OpenROAD cannot link the shell alone, so it
# stops at its netlist, and top links the two netlists into the full-size
# design, which is timed with all eight encoders in place.
# The flow's synthesis rules do not see a change to an include file or a
# hook script, so each netlist is stamped with the hash of its sources as
# a layout is, and the joined netlist is always linked again.
# Each flow step holds the build folder's memory lock shared, so that it
# never runs beside a detailed router of make pnr in the same folder.
synth: flow-home
	@$(call PNR_PREPARE,encoder_flat)
	@$(call PNR_PREPARE,shell)
	rm -rf $(foreach kind,results logs reports objects,$(SYN_DIR)/$(kind)/asap7/sbt/top)
	($(PNR_SHARED) && $(FLOW_MAKE) SBT_UNIT=encoder_flat synth)
	@$(call PNR_FINISH,encoder_flat)
	($(PNR_SHARED) && $(FLOW_MAKE) SBT_UNIT=shell $(abspath $(SYN_DIR)/results/asap7/sbt/shell/1_2_yosys.v))
	@$(call PNR_FINISH,shell)
	($(PNR_SHARED) && $(FLOW_MAKE) SBT_UNIT=top synth)
	@$(call FLOW_TIMES,encoder_flat/1_*.log shell/1_?_*.log top/1_*.log)
	@$(PNR_SHARED) || exit 1; $(call FLOW_CHECK,top,synth)

# The encoder's unit sizes come from the netlist with its units kept and
# its timing from the flattened one.
synth-encoder: flow-home
	($(PNR_SHARED) && $(FLOW_MAKE) SBT_UNIT=encoder synth)
	($(PNR_SHARED) && $(FLOW_MAKE) SBT_UNIT=encoder_flat synth)
	@$(call FLOW_TIMES,encoder/1_*.log encoder_flat/1_*.log)
	@($(PNR_SHARED) && $(call FLOW_CHECK,encoder,synth)); sizes=$$?; \
	  ($(PNR_SHARED) && $(call FLOW_CHECK,encoder_flat,synth)) && exit $$sizes

# One unit alone, for a quicker timing figure than the full size.
synth-%: flow-home
	($(PNR_SHARED) && $(FLOW_MAKE) SBT_UNIT=$* synth)
	@$(call FLOW_TIMES,$*/1_*.log)
	@$(PNR_SHARED) || exit 1; $(call FLOW_CHECK,$*,synth)

# LAYOUT UNITS
# Each encoder unit is laid out once, from the config that the parent's
# block rule reads and with the rule's own goal, so the same run is both
# the unit's sign-off and the parent's block. The fabric side is laid out
# alone from the main config. The longest unit comes first.
PNR_UNITS := enc_back enc_front enc_data fabric
PNR_ALL_UNITS := $(PNR_UNITS) top2
enc_front_BLOCK := sbt_frontend
enc_data_BLOCK := sbt_enc_data
enc_back_BLOCK := sbt_enc_back

# The three encoder layout units alone, with their boundary delays.
synth-units: synth-enc_front synth-enc_data synth-enc_back

# TWO-HART BUILD
# make pnr-top2 lays out sbt_top at two harts with each hart's three
# encoder units as hardened blocks. The parent's config sits beside the
# block configs because that is where the flow's block rule looks for them.
TOP2_CONFIG := syn/blocks/config.mk
TOP2_BLOCKS := sbt_frontend sbt_enc_data sbt_enc_back
TOP2_BLOCK_UNITS := enc_front enc_data enc_back
TOP2_MAKE = $(call FLOW_MAKE_WITH,$(TOP2_CONFIG)) SBT_UNIT=top2
BLOCK_MAKE = $(call FLOW_MAKE_WITH,syn/blocks/$(1)/config.mk)
UNIT_MAKE = $(if $(filter top2,$(1)),$(TOP2_MAKE),$(if $($(1)_BLOCK),$(call \
  BLOCK_MAKE,$($(1)_BLOCK)) generate_abstract,$(FLOW_MAKE) SBT_UNIT=$(1)))
UNIT_CHECK_MAKE = $(filter-out generate_abstract,$(call UNIT_MAKE,$(1)))

# HASH STAMP
# A run writes the hash of everything its unit is made from into
# pnr_hash.txt of its results, marked started, and marks it finished once
# the flow is through, so a stopped run is never taken for a whole one.
# The flow's rules do not see a change to an include file or a hook
# script, so a run whose stamp names another hash, or none, starts from an
# empty folder. The stamp lines carry no $(MAKE), so a dry run only
# prints them.
PNR_HASH = $(PYTHON) scripts/pnr_hash.py --work $(abspath $(SYN_DIR))
PNR_FOLDERS = $(foreach kind,results logs reports objects,$(SYN_DIR)/$(kind)/$$folder)
PNR_STAMP = $(SYN_DIR)/results/$$folder/pnr_hash.txt
PNR_UNIT_HASH = hash=$$($(PNR_HASH) $(1)) && folder=$$($(PNR_HASH) --folder $(1)) && test -n "$$folder"

# A run of the tree's hash is resumed, less the logs of steps that failed
# or were ended, because the flow keeps a failed step's log under its
# final name and takes a step whose product is that log for done.
PNR_FAILED_LOGS = grep -l -E '^Command (exited with non-zero status|terminated by signal)' \
  $(SYN_DIR)/logs/$$folder/*.log 2>/dev/null
PNR_PREPARE = $(call PNR_UNIT_HASH,$(1)) || exit 1; \
  if [ "$$(cut -d' ' -f1 $(PNR_STAMP) 2>/dev/null)" != "$$hash" ]; then \
    echo "$(1): no run of hash $$hash in the build folder, so it starts from an empty folder"; \
    rm -rf $(PNR_FOLDERS); \
  else \
    for log in $$($(PNR_FAILED_LOGS)); do echo "$(1): runs the failed step of $$log again"; rm -f $$log; done; \
  fi; \
  mkdir -p $(SYN_DIR)/results/$$folder && echo "$$hash started" > $(PNR_STAMP)
PNR_FINISH = folder=$$($(PNR_HASH) --folder $(1)) && test -n "$$folder" && read hash state < $(PNR_STAMP) && \
  echo "$$hash finished" > $(PNR_STAMP)

.PHONY: pnr-top2 pnr-link pnr-check $(addprefix pnr-,$(PNR_ALL_UNITS)) \
  $(addprefix pnr-layout-,$(PNR_ALL_UNITS))

# MEMORY LOCK
# A detailed router takes up to 22.5 GB, nearly all of a 24 GB machine,
# and the other steps take a few GB each. make pnr therefore runs the
# units side by side under one lock file: each flow stage and each check
# holds it shared, and a unit's detailed route holds it alone, so while a
# router runs no other step does. The steps of make synth, make
# synth-encoder and make synth-UNIT hold it shared as well. The lock
# belongs to the build folder, so runs in other folders and other
# programs are not held back by it. A router first takes the gate, which
# every shared holder passes through, so that new steps wait behind it
# instead of keeping it out. The router's threads are PNR_ROUTE_JOBS, at
# which the routers' peak memory was measured.
PNR_ROUTE_JOBS ?= 6
PNR_LOCK = $(abspath $(SYN_DIR))/layout.lock
PNR_GATE = $(abspath $(SYN_DIR))/layout.gate
# Each is the start of a subshell, which holds the lock on an open file
# until it ends.
PNR_SHARED = mkdir -p $(SYN_DIR) && flock $(PNR_GATE) true && exec 9>>$(PNR_LOCK) && flock -s 9
PNR_ALONE = mkdir -p $(SYN_DIR) && exec 8>>$(PNR_GATE) && flock 8 && exec 9>>$(PNR_LOCK) && flock 9

# A unit runs its stages up to global route, then its detailed route
# alone, then the rest of its goal. Each command runs under the lock and
# goes on only where the one before it passed.
PNR_STAGES := synth floorplan place cts grt
PNR_ROUTE_ODB = $(abspath $(SYN_DIR))/results/$$folder/5_2_route.odb

$(addprefix pnr-layout-,$(PNR_ALL_UNITS)): pnr-layout-%: flow-home
	@$(call PNR_PREPARE,$*)
	@test -n "$(FLOW_MALLOC)" || echo "warning: no jemalloc on this system, so the detailed router runs under glibc's allocator, which has run out of memory on the back end"
	@for stage in $(PNR_STAGES); do \
	  ($(PNR_SHARED) && $(call UNIT_CHECK_MAKE,$*) $$stage) || exit 1; \
	done
	@folder=$$($(PNR_HASH) --folder $*) && test -n "$$folder" && \
	  ($(PNR_ALONE) && $(FLOW_ROUTE_MALLOC)$(call UNIT_CHECK_MAKE,$*) NUM_CORES=$(PNR_ROUTE_JOBS) $(PNR_ROUTE_ODB))
	@($(PNR_SHARED) && $(call UNIT_MAKE,$*))
	@$(call PNR_FINISH,$*)

# A unit's layout prints to a log of its own in the build folder, so that
# the units of make pnr do not mix their output.
$(addprefix pnr-,$(PNR_UNITS)): pnr-%: flow-home
	@mkdir -p $(SYN_DIR); echo "$*: laying out, flow output in $(SYN_DIR)/$*_layout.log"; \
	if ! $(MAKE) --no-print-directory pnr-layout-$* > $(SYN_DIR)/$*_layout.log 2>&1; then \
	  tail -30 $(SYN_DIR)/$*_layout.log; echo "error: $* was not laid out" >&2; exit 1; \
	fi
	@$(PNR_SHARED) || exit 1; $(call FLOW_CHECK,$*,final,$(call UNIT_CHECK_MAKE,$*))

# The sign-off check of one unit at one stage, also of a stopped run.
pnr-check: flow-home
	@test -n "$(filter $(UNIT),$(PNR_ALL_UNITS))" || \
	  { echo "error: UNIT must be one of $(PNR_ALL_UNITS)" >&2; exit 1; }
	@$(call FLOW_CHECK,$(UNIT),$(or $(STAGE),final),$(call UNIT_CHECK_MAKE,$(UNIT)))

# make pnr lays the two-hart build out unit by unit, because it is past
# the size that one layout takes, with the units side by side under the
# memory lock. The layout rule compares only the stamp's hash. A unit
# whose stamp names the tree's hash keeps its folder, finished or only
# started, and the flow's own rules resume it. A unit that fails its
# layout or its sign-off does not stop the others, but fails the target.
PNR_PARALLEL ?= $(words $(PNR_UNITS))

pnr: flow-home
	@$(MAKE) --no-print-directory -k -j$(PNR_PARALLEL) $(addprefix pnr-,$(PNR_UNITS)) \
	  && echo "make pnr: all of $(PNR_UNITS) laid out and signed off" \
	  || { echo "error: make pnr: a unit failed its layout or its sign-off" >&2; exit 1; }

# A block is reused from this build folder as it is while its stamp names
# the tree's hash and a finished run. Otherwise its layout rule runs.
# Every block is checked again, and a failed sign-off does not stop the
# parent but fails the target.
pnr-top2: flow-home
	@status=0; \
	for unit in $(TOP2_BLOCK_UNITS); do \
	  if $(call PNR_UNIT_HASH,$$unit) && [ "$$(cat $(PNR_STAMP) 2>/dev/null)" = "$$hash finished" ]; then \
	    echo "$$unit: reuses its finished run of hash $$hash in the build folder"; \
	  else \
	    $(MAKE) --no-print-directory pnr-layout-$$unit || exit 1; \
	  fi; \
	  $(MAKE) --no-print-directory pnr-check UNIT=$$unit STAGE=final || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-layout-top2 || exit 1; \
	$(MAKE) --no-print-directory pnr-check UNIT=top2 STAGE=final || status=1; \
	exit $$status

# A quicker check that the two-hart build links, without the blocks'
# layout. Each block stops at floorplan, where its pins are placed and its
# abstract is made, and the parent then runs to floorplan.
# These abstracts get a variant of their own, because the block rule would
# take any LEF it finds in the real variant as final.
LINK_VARIANT := FLOW_VARIANT=top2_link

pnr-link: flow-home
	@for block in $(TOP2_BLOCKS); do \
	  $(call BLOCK_MAKE,$$block) $(LINK_VARIANT) floorplan && \
	  $(call BLOCK_MAKE,$$block) $(LINK_VARIANT) run RUN_SCRIPT=$(abspath syn/blocks/place_pins.tcl) \
	    RUN_LOG_NAME_STEM=2_5_place_pins && \
	  $(call BLOCK_MAKE,$$block) $(LINK_VARIANT) ABSTRACT_SOURCE=2_floorplan_pins do-generate_abstract \
	  || exit 1; \
	done
	$(TOP2_MAKE) $(LINK_VARIANT) floorplan

# SIGN-OFF REPORTS
# pnr-report prints one row for each layout unit from the build folder
# alone. gls runs the routed netlists of the build folder in Icarus, or the
# synthesized ones where a unit has no finished layout of this tree, and
# says which (needs FLOW_HOME for the cell models).
.PHONY: pnr-report

# The parent is a further check outside make pnr, so its row is printed
# only when asked for (PNR_REPORT_UNITS="$(PNR_ALL_UNITS)").
PNR_REPORT_UNITS ?= $(PNR_UNITS)

pnr-report:
	$(PYTHON) scripts/pnr_report.py --work $(abspath $(SYN_DIR)) $(PNR_REPORT_UNITS)

$(eval $(call fragment,dv/gls/gls.mk,gls))

clean:
	rm -rf $(BUILD_DIR)
