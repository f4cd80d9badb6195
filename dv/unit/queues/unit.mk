BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_QUEUES_DIR := $(BUILD_DIR)/unit/queues
UNIT_QUEUES_SEEDS := 1 2 3
UNIT_QUEUES_RTL := rtl/lib/sim/fakeregfile_64x64.v rtl/lib/sbt_ram_rf.v rtl/encoder/sbt_evq.v \
  rtl/encoder/sbt_bq.v
UNIT_QUEUES_SRC := dv/unit/queues/tb_sbt_queues.sv $(UNIT_QUEUES_RTL) dv/sva/sbt_queue_sva.sv

.PHONY: unit-queues

# Registers and macro rows start from random values, so nothing may rely on
# an initial state.
$(UNIT_QUEUES_DIR)/tb_sbt_queues: $(UNIT_QUEUES_SRC) rtl/include/sbt_defs.vh
	mkdir -p $(UNIT_QUEUES_DIR)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include \
	  --x-assign unique --x-initial unique --top-module tb_sbt_queues \
	  -Mdir $(UNIT_QUEUES_DIR) -o tb_sbt_queues $(UNIT_QUEUES_SRC) > $(UNIT_QUEUES_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_QUEUES_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash, a
# failed assertion or a time-out fails.
unit-queues: $(UNIT_QUEUES_DIR)/tb_sbt_queues
	@for seed in $(UNIT_QUEUES_SEEDS); do \
	  timeout 300 $(UNIT_QUEUES_DIR)/tb_sbt_queues +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $(UNIT_QUEUES_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_QUEUES_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_QUEUES_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|ERROR|FAIL|Assertion' $(UNIT_QUEUES_DIR)/seed_$$seed.log; exit 1; fi; \
	done
