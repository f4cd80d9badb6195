BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_DATA_DIR := $(BUILD_DIR)/unit/data
UNIT_DATA_SEEDS := 1 2 3
UNIT_DATA_SRC := dv/unit/data/tb_sbt_enc_data.sv dv/sva/sbt_data_sva.sv rtl/lib/sim/fakeregfile_64x64.v \
  rtl/lib/sbt_ram_rf.v rtl/encoder/sbt_trim.v rtl/encoder/sbt_dq.v rtl/encoder/sbt_dcmp.v rtl/encoder/sbt_enc_data.v

.PHONY: unit-data

$(UNIT_DATA_DIR)/tb_sbt_enc_data: $(UNIT_DATA_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_de_defs.vh
	mkdir -p $(UNIT_DATA_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -Wall -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_enc_data \
	  -Mdir $(UNIT_DATA_DIR) -o tb_sbt_enc_data $(UNIT_DATA_SRC) > $(UNIT_DATA_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_DATA_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash or time-out fails.
unit-data: $(UNIT_DATA_DIR)/tb_sbt_enc_data
	@for seed in $(UNIT_DATA_SEEDS); do \
	  $(UNIT_DATA_DIR)/tb_sbt_enc_data +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $(UNIT_DATA_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_DATA_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_DATA_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|FAIL|Assertion' $(UNIT_DATA_DIR)/seed_$$seed.log; exit 1; fi; \
	done
