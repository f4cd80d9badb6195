BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_FORMER_DIR := $(BUILD_DIR)/unit/former
UNIT_FORMER_SEEDS := 1 2 3
UNIT_FORMER_SRC := dv/unit/former/tb_sbt_former.sv dv/sva/sbt_former_interval_sva.sv rtl/encoder/sbt_former.v

.PHONY: unit-former

$(UNIT_FORMER_DIR)/tb_sbt_former: $(UNIT_FORMER_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh
	mkdir -p $(UNIT_FORMER_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_former \
	  -Mdir $(UNIT_FORMER_DIR) -o tb_sbt_former $(UNIT_FORMER_SRC) > $(UNIT_FORMER_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_FORMER_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash or time-out fails.
unit-former: $(UNIT_FORMER_DIR)/tb_sbt_former
	@for seed in $(UNIT_FORMER_SEEDS); do \
	  $(UNIT_FORMER_DIR)/tb_sbt_former +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $(UNIT_FORMER_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_FORMER_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_FORMER_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|FAIL|Assertion' $(UNIT_FORMER_DIR)/seed_$$seed.log; exit 1; fi; \
	done
