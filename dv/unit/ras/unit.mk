BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_RAS_DIR := $(BUILD_DIR)/unit/ras
UNIT_RAS_SEEDS := 1 2 3
UNIT_RAS_SRC := dv/unit/ras/tb_sbt_ras.sv rtl/encoder/sbt_ras.v

.PHONY: unit-ras

# Registers start from random values, so nothing may rely on an initial state.
$(UNIT_RAS_DIR)/tb_sbt_ras: $(UNIT_RAS_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_fe_defs.vh
	mkdir -p $(UNIT_RAS_DIR)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include \
	  --x-assign unique --x-initial unique --top-module tb_sbt_ras \
	  -Mdir $(UNIT_RAS_DIR) -o tb_sbt_ras $(UNIT_RAS_SRC) > $(UNIT_RAS_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_RAS_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash or a
# time-out fails.
unit-ras: $(UNIT_RAS_DIR)/tb_sbt_ras
	@for seed in $(UNIT_RAS_SEEDS); do \
	  timeout 300 $(UNIT_RAS_DIR)/tb_sbt_ras +seed=$$seed +verilator+seed+$$seed \
	    +verilator+rand+reset+2 > $(UNIT_RAS_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_RAS_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_RAS_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|ERROR|FAIL|Assertion' $(UNIT_RAS_DIR)/seed_$$seed.log; exit 1; fi; \
	done
