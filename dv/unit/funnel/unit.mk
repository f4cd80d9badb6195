UNIT_FUNNEL_DIR := $(BUILD_DIR)/unit/funnel
UNIT_FUNNEL_SEEDS ?= 1 2 3 4 5
UNIT_FUNNEL_ODD_SEEDS ?= 1 2
UNIT_FUNNEL_SRC := rtl/fabric/sbt_funnel.v dv/sva/sbt_fabric_sva.sv dv/sva/sbt_funnel_props_sva.sv \
  dv/unit/funnel/tb_funnel.sv

# Eight harts, and three so the hart index wraps at a count that is not a
# power of two.
.PHONY: unit-funnel
unit-funnel: $(UNIT_FUNNEL_DIR)/obj/Vtb_funnel $(UNIT_FUNNEL_DIR)/obj3/Vtb_funnel
	@for run in $(addprefix obj:,$(UNIT_FUNNEL_SEEDS)) $(addprefix obj3:,$(UNIT_FUNNEL_ODD_SEEDS)); do \
	  obj=$${run%%:*}; seed=$${run##*:}; \
	  echo "unit-funnel $$obj seed $$seed"; \
	  $(UNIT_FUNNEL_DIR)/$$obj/Vtb_funnel +seed=$$seed > $(UNIT_FUNNEL_DIR)/$${obj}_seed_$$seed.log 2>&1; \
	  status=$$?; grep -E "^(PASS|FAIL|segments)" $(UNIT_FUNNEL_DIR)/$${obj}_seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_FUNNEL_DIR)/$${obj}_seed_$$seed.log; then exit 1; fi; \
	done

$(UNIT_FUNNEL_DIR)/obj3/Vtb_funnel: $(UNIT_FUNNEL_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh
	@mkdir -p $(UNIT_FUNNEL_DIR)
	verilator --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include +define+SBT_SVA_FUNNEL_ONLY -GNUM_HARTS=3 \
	  --top-module tb_funnel --Mdir $(UNIT_FUNNEL_DIR)/obj3 -o Vtb_funnel $(UNIT_FUNNEL_SRC) \
	  > $(UNIT_FUNNEL_DIR)/build3.log 2>&1 || { tail -n 30 $(UNIT_FUNNEL_DIR)/build3.log; exit 1; }

$(UNIT_FUNNEL_DIR)/obj/Vtb_funnel: $(UNIT_FUNNEL_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh
	@mkdir -p $(UNIT_FUNNEL_DIR)
	verilator --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include +define+SBT_SVA_FUNNEL_ONLY \
	  --top-module tb_funnel --Mdir $(UNIT_FUNNEL_DIR)/obj -o Vtb_funnel $(UNIT_FUNNEL_SRC) \
	  > $(UNIT_FUNNEL_DIR)/build.log 2>&1 || { tail -n 30 $(UNIT_FUNNEL_DIR)/build.log; exit 1; }

# The funnel fed by real FIFOs, so the weights are checked with every FIFO
# kept full. Eight harts run at the nominal clocks. Two harts run clk_core
# at 1 GHz, the fast end of the ratio range, because at 600 MHz one writer
# fills only three quarters of the fabric cycles and hart 0 alone is
# weighted for 80% of them.
UNIT_FUNNEL_FIFO_SEEDS ?= 1 2 3
UNIT_FUNNEL_FIFO_SRC := rtl/lib/sim/fakeregfile_64x64.v rtl/lib/sbt_sync_cell.v \
  rtl/lib/sbt_reset_bridge.v rtl/lib/sbt_ram_2c.v rtl/fabric/sbt_enc_fifo.v rtl/fabric/sbt_funnel.v \
  dv/sva/sbt_fabric_sva.sv dv/sva/sbt_funnel_props_sva.sv dv/unit/funnel/tb_funnel_fifo.sv
UNIT_FUNNEL_FIFO_PARAMS_fifo8 :=
UNIT_FUNNEL_FIFO_PARAMS_fifo2 := -GNUM_HARTS=2 -GCORE_HALF_PS=500

.PHONY: unit-funnel-fifo
unit-funnel: unit-funnel-fifo
unit-funnel-fifo: $(UNIT_FUNNEL_DIR)/fifo8/Vtb_funnel_fifo $(UNIT_FUNNEL_DIR)/fifo2/Vtb_funnel_fifo
	@for run in $(addprefix fifo8:,$(UNIT_FUNNEL_FIFO_SEEDS)) $(addprefix fifo2:,$(UNIT_FUNNEL_FIFO_SEEDS)); do \
	  obj=$${run%%:*}; seed=$${run##*:}; \
	  echo "unit-funnel $$obj seed $$seed"; \
	  $(UNIT_FUNNEL_DIR)/$$obj/Vtb_funnel_fifo +seed=$$seed > $(UNIT_FUNNEL_DIR)/$${obj}_seed_$$seed.log 2>&1; \
	  status=$$?; grep -E "^(PASS|FAIL|ERROR|back to back)" $(UNIT_FUNNEL_DIR)/$${obj}_seed_$$seed.log | head -20; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_FUNNEL_DIR)/$${obj}_seed_$$seed.log; then exit 1; fi; \
	done

$(UNIT_FUNNEL_DIR)/fifo8/Vtb_funnel_fifo $(UNIT_FUNNEL_DIR)/fifo2/Vtb_funnel_fifo: \
  $(UNIT_FUNNEL_DIR)/%/Vtb_funnel_fifo: $(UNIT_FUNNEL_FIFO_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh
	@mkdir -p $(UNIT_FUNNEL_DIR)
	verilator --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Irtl/include +define+SBT_SVA_FUNNEL_ONLY \
	  $(UNIT_FUNNEL_FIFO_PARAMS_$*) --top-module tb_funnel_fifo --Mdir $(UNIT_FUNNEL_DIR)/$* -o Vtb_funnel_fifo \
	  $(UNIT_FUNNEL_FIFO_SRC) > $(UNIT_FUNNEL_DIR)/build_$*.log 2>&1 || { tail -n 30 $(UNIT_FUNNEL_DIR)/build_$*.log; exit 1; }
