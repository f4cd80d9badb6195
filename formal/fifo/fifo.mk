FORMAL_FIFO_DIR := $(BUILD_DIR)/formal/fifo
FORMAL_FIFO_TASKS := prove wide cover
FORMAL_FIFO_SRC := formal/fifo/sbt_fifo.sby formal/fifo/sbt_fifo_formal.sv \
  formal/common/sbt_clock_enable_map.v formal/common/sbt_sync_cell_meta.v \
  formal/common/sbt_tick_ratio.sv \
  formal/fifo/fakeregfile_formal.v rtl/lib/sbt_reset_sync.v rtl/lib/sbt_reset_bridge.v \
  rtl/lib/sbt_ram_2c.v rtl/fabric/sbt_enc_fifo.v rtl/include/sbt_defs.vh \
  rtl/include/sbt_fab_defs.vh

.PHONY: formal-fifo $(addprefix formal-fifo-,$(FORMAL_FIFO_TASKS))

formal-fifo: $(addprefix formal-fifo-,$(FORMAL_FIFO_TASKS))

# sby exits non-zero unless the task ends in PASS, so a failed or undecided
# proof and an unreached cover both fail the target.
$(addprefix formal-fifo-,$(FORMAL_FIFO_TASKS)): formal-fifo-%: $(FORMAL_FIFO_SRC)
	@mkdir -p $(FORMAL_FIFO_DIR)
	@start=$$(date +%s); \
	cd formal/fifo && sby -f -d $(abspath $(FORMAL_FIFO_DIR))/$* sbt_fifo.sby $* \
	  > $(abspath $(FORMAL_FIFO_DIR))/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-fifo $*: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|Unreached|summary|DONE' \
	  $(abspath $(FORMAL_FIFO_DIR))/$*.log | tail -8; fi; \
	exit $$status
