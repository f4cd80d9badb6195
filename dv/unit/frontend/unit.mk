BUILD_DIR ?= build
VERILATOR ?= verilator
JOBS ?= 2

UNIT_FRONTEND_DIR := $(BUILD_DIR)/unit/frontend
UNIT_FRONTEND_RTL := rtl/encoder/sbt_ingress.v rtl/encoder/sbt_filter.v rtl/encoder/sbt_sync.v rtl/encoder/sbt_sync_count.v \
  rtl/encoder/sbt_ras.v rtl/encoder/sbt_bmap.v rtl/encoder/sbt_items.v rtl/encoder/sbt_frontend.v
UNIT_FRONTEND_SRC := dv/unit/frontend/tb_sbt_frontend.sv dv/sva/sbt_frontend_sva.sv $(UNIT_FRONTEND_RTL)

.PHONY: unit-frontend

# The front-end checkers are bound, so their assertions run with the test.
$(UNIT_FRONTEND_DIR)/tb_sbt_frontend: $(UNIT_FRONTEND_SRC) $(wildcard rtl/include/*.vh)
	mkdir -p $(UNIT_FRONTEND_DIR)
	$(VERILATOR) --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include --x-assign unique --x-initial unique \
	  --top-module tb_sbt_frontend \
	  -Mdir $(UNIT_FRONTEND_DIR) -o tb_sbt_frontend $(UNIT_FRONTEND_SRC) > $(UNIT_FRONTEND_DIR)/build.log 2>&1 \
	  || { tail -n 30 $(UNIT_FRONTEND_DIR)/build.log; exit 1; }

# The test passes only on a clean exit with its closing line, so a crash or hang fails.
unit-frontend: $(UNIT_FRONTEND_DIR)/tb_sbt_frontend
	@timeout 120 $(UNIT_FRONTEND_DIR)/tb_sbt_frontend +verilator+rand+reset+2 > $(UNIT_FRONTEND_DIR)/run.log 2>&1; \
	status=$$?; grep -h -E '^frontend' $(UNIT_FRONTEND_DIR)/run.log; \
	if [ $$status -ne 0 ] || ! grep -q '^frontend: [1-9][0-9]* passed, 0 failed$$' \
	  $(UNIT_FRONTEND_DIR)/run.log; then \
	  grep -m 30 -E -A2 'MISMATCH|Error|Assertion|FAILED' $(UNIT_FRONTEND_DIR)/run.log; exit 1; fi
