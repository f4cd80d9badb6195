FORMAL_AXI_DIR := $(BUILD_DIR)/formal/axi
FORMAL_AXI_TASKS := prove cover
FORMAL_AXI_SRC := formal/axi/axi.sby formal/axi/sbt_axi_formal.sv rtl/fabric/sbt_axi_count.v \
  rtl/fabric/sbt_axi_writer.v rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh \
  rtl/include/sbt_axi_defs.vh

FORMAL_TARGETS += formal-axi

.PHONY: formal-axi $(addprefix formal-axi-,$(FORMAL_AXI_TASKS))

formal-axi: $(addprefix formal-axi-,$(FORMAL_AXI_TASKS))

# sby reads its file list relative to the folder it runs in, and a proof that
# ends undecided or on its time limit, or a cover left unreached, exits
# non-zero.
$(addprefix formal-axi-,$(FORMAL_AXI_TASKS)): formal-axi-%: $(FORMAL_AXI_SRC)
	@mkdir -p $(FORMAL_AXI_DIR)
	@start=$$(date +%s); \
	cd formal/axi && sby -f -d $(abspath $(FORMAL_AXI_DIR))/$* axi.sby $* \
	  > $(abspath $(FORMAL_AXI_DIR))/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-axi $*: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|Unreached|summary|DONE' \
	  $(abspath $(FORMAL_AXI_DIR))/$*.log | tail -8; fi; \
	exit $$status
