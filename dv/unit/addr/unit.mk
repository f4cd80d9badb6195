BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_ADDR_DIR := $(BUILD_DIR)/unit/addr
UNIT_ADDR_SEEDS := 1 2 3
UNIT_ADDR_SRC := dv/unit/addr/tb_sbt_addr.sv rtl/encoder/sbt_trim.v rtl/encoder/sbt_addr.v

.PHONY: unit-addr

$(UNIT_ADDR_DIR)/tb_sbt_addr: $(UNIT_ADDR_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh
	mkdir -p $(UNIT_ADDR_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_addr \
	  -Mdir $(UNIT_ADDR_DIR) -o tb_sbt_addr $(UNIT_ADDR_SRC) > $(UNIT_ADDR_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_ADDR_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash or time-out fails.
unit-addr: $(UNIT_ADDR_DIR)/tb_sbt_addr
	@for seed in $(UNIT_ADDR_SEEDS); do \
	  $(UNIT_ADDR_DIR)/tb_sbt_addr +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $(UNIT_ADDR_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_ADDR_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_ADDR_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|FAIL|Assertion' $(UNIT_ADDR_DIR)/seed_$$seed.log; exit 1; fi; \
	done
