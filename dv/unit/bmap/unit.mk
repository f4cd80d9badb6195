BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_BMAP_DIR ?= $(BUILD_DIR)/unit/bmap
UNIT_BMAP_RTL ?= rtl/encoder/sbt_bmap.v
UNIT_BMAP_SEEDS ?= 1 2 3
UNIT_BMAP_SRC := dv/unit/bmap/tb_sbt_bmap.sv $(UNIT_BMAP_RTL)

.PHONY: unit-bmap

$(UNIT_BMAP_DIR)/tb_sbt_bmap: $(UNIT_BMAP_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_fe_defs.vh
	mkdir -p $(UNIT_BMAP_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -Wall -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_bmap \
	  -Mdir $(UNIT_BMAP_DIR) -o tb_sbt_bmap $(UNIT_BMAP_SRC) > $(UNIT_BMAP_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_BMAP_DIR)/build.log; exit 1; }

# A seed passes only on a clean exit with its closing line, so a crash or hang fails.
unit-bmap: $(UNIT_BMAP_DIR)/tb_sbt_bmap
	@for seed in $(UNIT_BMAP_SEEDS); do \
	  timeout 120 $(UNIT_BMAP_DIR)/tb_sbt_bmap +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $(UNIT_BMAP_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^bmap' $(UNIT_BMAP_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^bmap: [1-9][0-9]* passed, 0 failed$$' \
	    $(UNIT_BMAP_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'MISMATCH|Error|Assertion' $(UNIT_BMAP_DIR)/seed_$$seed.log; exit 1; fi; \
	done
