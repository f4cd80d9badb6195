BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_REGS_DIR := $(BUILD_DIR)/unit/regs
UNIT_REGS_SEEDS := 1 2 3
UNIT_REGS_SRC := dv/unit/regs/tb_sbt_regs.sv rtl/fabric/sbt_regs.v dv/sva/sbt_fabric_sva.sv
UNIT_REGS_SYNC_SRC := dv/unit/regs/tb_sbt_pulse_sync.sv rtl/lib/sbt_sync_cell.v \
  rtl/lib/sbt_pulse_sync.v
UNIT_REGS_DEPS := rtl/include/sbt_regs.vh rtl/include/sbt_fab_defs.vh rtl/include/sbt_defs.vh
UNIT_REGS_FLAGS := --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include \
  --no-sched-zero-delay --x-assign unique --x-initial unique

.PHONY: unit-regs

# The register file with the APB checker bound, at eight harts and at three
# so that absent harts are covered, and the trigger crossing on its own.
$(UNIT_REGS_DIR)/h8/tb_sbt_regs: $(UNIT_REGS_SRC) $(UNIT_REGS_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_REGS_FLAGS) --top-module tb_sbt_regs -Mdir $(@D) -o tb_sbt_regs \
	  $(UNIT_REGS_SRC) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(UNIT_REGS_DIR)/h3/tb_sbt_regs: $(UNIT_REGS_SRC) $(UNIT_REGS_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_REGS_FLAGS) -GNUM_HARTS=3 --top-module tb_sbt_regs -Mdir $(@D) \
	  -o tb_sbt_regs $(UNIT_REGS_SRC) > $(@D)/build.log 2>&1 || { tail -n 30 $(@D)/build.log; exit 1; }

$(UNIT_REGS_DIR)/sync/tb_sbt_pulse_sync: $(UNIT_REGS_SYNC_SRC) $(UNIT_REGS_DEPS)
	mkdir -p $(@D)
	$(VERILATOR) $(UNIT_REGS_FLAGS) --top-module tb_sbt_pulse_sync -Mdir $(@D) \
	  -o tb_sbt_pulse_sync $(UNIT_REGS_SYNC_SRC) > $(@D)/build.log 2>&1 \
	  || { tail -n 30 $(@D)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash, a
# failed assertion or a time-out fails.
unit-regs: $(UNIT_REGS_DIR)/h8/tb_sbt_regs $(UNIT_REGS_DIR)/h3/tb_sbt_regs \
  $(UNIT_REGS_DIR)/sync/tb_sbt_pulse_sync
	@for run in $(foreach seed,$(UNIT_REGS_SEEDS),h8/tb_sbt_regs:$(seed) h3/tb_sbt_regs:$(seed) \
	  sync/tb_sbt_pulse_sync:$(seed)); do \
	  bin=$${run%%:*}; seed=$${run##*:}; log=$(UNIT_REGS_DIR)/$${bin%%/*}_seed_$$seed.log; \
	  echo "unit-regs $${bin%%/*} seed $$seed"; \
	  timeout 300 $(UNIT_REGS_DIR)/$$bin +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $$log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $$log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $$log; then \
	    grep -m 20 -E 'Error|ERROR|FAIL|Assertion' $$log; exit 1; fi; \
	done
