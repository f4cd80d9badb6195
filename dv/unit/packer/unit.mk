BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

# With UNIT_PACKER_COVERAGE=1 the bench is built apart with the checkers'
# cover points counted, and each seed writes seed_N.dat for verilator_coverage.
UNIT_PACKER_COVERAGE ?= 0
UNIT_PACKER_COV := $(filter 1,$(UNIT_PACKER_COVERAGE))
UNIT_PACKER_DIR := $(BUILD_DIR)/unit/packer$(if $(UNIT_PACKER_COV),_cov)
UNIT_PACKER_SEEDS := 1 2 3
UNIT_PACKER_SRC := dv/unit/packer/tb_sbt_packer.sv rtl/encoder/sbt_packer.v dv/sva/sbt_backend_sva.sv

.PHONY: unit-packer

$(UNIT_PACKER_DIR)/tb_sbt_packer: $(UNIT_PACKER_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh
	mkdir -p $(UNIT_PACKER_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique $(if $(UNIT_PACKER_COV),--coverage-user) \
	  -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_packer \
	  -Mdir $(UNIT_PACKER_DIR) -o tb_sbt_packer $(UNIT_PACKER_SRC) > $(UNIT_PACKER_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_PACKER_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash or time-out fails.
unit-packer: $(UNIT_PACKER_DIR)/tb_sbt_packer
	@for seed in $(UNIT_PACKER_SEEDS); do \
	  $(UNIT_PACKER_DIR)/tb_sbt_packer +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    $(if $(UNIT_PACKER_COV),+verilator+coverage+file+$(UNIT_PACKER_DIR)/seed_$$seed.dat) > $(UNIT_PACKER_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_PACKER_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_PACKER_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|FAIL|Assertion' $(UNIT_PACKER_DIR)/seed_$$seed.log; exit 1; fi; \
	done
