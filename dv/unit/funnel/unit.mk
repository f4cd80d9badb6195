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
