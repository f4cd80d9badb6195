BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_BACKEND_DIR := $(BUILD_DIR)/unit/backend
UNIT_BACKEND_SEEDS := 1 2 3
UNIT_BACKEND_SRC := dv/unit/backend/tb_backend_pkg.sv dv/unit/backend/tb_former_recorder.sv \
  dv/unit/backend/tb_sbt_backend.sv rtl/encoder/sbt_backend.v rtl/encoder/sbt_trim.v rtl/encoder/sbt_addr.v rtl/encoder/sbt_jtc.v \
  rtl/encoder/sbt_packer.v dv/sva/sbt_backend_sva.sv
UNIT_DP_QUEUE_SRC := dv/unit/backend/tb_dp_taker.sv dv/unit/backend/tb_sbt_dp_queue.sv \
  rtl/encoder/sbt_enc_back.v rtl/encoder/sbt_evq.v rtl/encoder/sbt_bq.v rtl/lib/sbt_ram_rf.v \
  rtl/lib/sim/fakeregfile_64x64.v

.PHONY: unit-backend

# The former is the testbench's own recorder, so the back end is checked
# pass by pass against the reference rules.
$(UNIT_BACKEND_DIR)/tb_sbt_backend: $(UNIT_BACKEND_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh \
  rtl/include/sbt_regs.vh rtl/include/sbt_canonical.vh
	mkdir -p $(UNIT_BACKEND_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_backend \
	  -Mdir $(UNIT_BACKEND_DIR) -o tb_sbt_backend $(UNIT_BACKEND_SRC) > $(UNIT_BACKEND_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_BACKEND_DIR)/build.log; exit 1; }

# The data packet output queue has a bench of its own, which keeps the real
# back-end unit and replaces the back end with a taker of random heads.
UNIT_DP_QUEUE_DIR := $(UNIT_BACKEND_DIR)/dp_queue

$(UNIT_DP_QUEUE_DIR)/tb_sbt_dp_queue: $(UNIT_DP_QUEUE_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh \
  rtl/include/sbt_regs.vh
	mkdir -p $(UNIT_DP_QUEUE_DIR)
	$(VERILATOR) --binary --timing --assert --x-assign unique --x-initial unique -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --top-module tb_sbt_dp_queue \
	  -Mdir $(UNIT_DP_QUEUE_DIR) -o tb_sbt_dp_queue $(UNIT_DP_QUEUE_SRC) > $(UNIT_DP_QUEUE_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_DP_QUEUE_DIR)/build.log; exit 1; }

# A seed passes only when it prints PASS and exits cleanly, so a crash or time-out fails.
unit-backend: $(UNIT_BACKEND_DIR)/tb_sbt_backend $(UNIT_DP_QUEUE_DIR)/tb_sbt_dp_queue
	@for seed in $(UNIT_BACKEND_SEEDS); do \
	  $(UNIT_BACKEND_DIR)/tb_sbt_backend +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $(UNIT_BACKEND_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_BACKEND_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_BACKEND_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|FAIL|Assertion' $(UNIT_BACKEND_DIR)/seed_$$seed.log; exit 1; fi; \
	done
	@for seed in $(UNIT_BACKEND_SEEDS); do \
	  $(UNIT_DP_QUEUE_DIR)/tb_sbt_dp_queue +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 > $(UNIT_DP_QUEUE_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(UNIT_DP_QUEUE_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_DP_QUEUE_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|ERROR|FAIL|Assertion' $(UNIT_DP_QUEUE_DIR)/seed_$$seed.log; exit 1; fi; \
	done
