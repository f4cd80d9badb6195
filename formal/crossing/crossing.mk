FORMAL_CROSSING_DIR := $(BUILD_DIR)/formal/crossing
FORMAL_CROSSING_COMMON := formal/common/sbt_clock_enable_map.v formal/common/sbt_sync_cell_meta.v \
  formal/common/sbt_tick_ratio.sv rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh \
  rtl/lib/sbt_reset_sync.v

# Each proof has its own target, which runs its tasks.
FORMAL_CROSSING_PROOFS := timebase pulse count
FORMAL_CROSSING_TASKS_timebase := prove cover
FORMAL_CROSSING_TASKS_pulse := prove spaced cover
FORMAL_CROSSING_TASKS_count := resets cover
FORMAL_CROSSING_SRC_timebase := formal/crossing/timebase.sby formal/crossing/sbt_timebase_formal.sv \
  rtl/encoder/sbt_timebase.v
FORMAL_CROSSING_SRC_pulse := formal/crossing/pulse.sby formal/crossing/sbt_pulse_formal.sv \
  rtl/lib/sbt_pulse_sync.v
FORMAL_CROSSING_SRC_count := formal/crossing/count.sby formal/crossing/sbt_count_formal.sv \
  formal/fifo/fakeregfile_formal.v rtl/lib/sbt_reset_bridge.v rtl/lib/sbt_ram_2c.v \
  rtl/fabric/sbt_enc_fifo.v

FORMAL_TARGETS += $(addprefix formal-,$(FORMAL_CROSSING_PROOFS))

define formal_crossing_rules
.PHONY: formal-$(1) $$(addprefix formal-$(1)-,$$(FORMAL_CROSSING_TASKS_$(1)))

formal-$(1): $$(addprefix formal-$(1)-,$$(FORMAL_CROSSING_TASKS_$(1)))

# sby exits non-zero unless the task ends in PASS, so a failed, undecided
# or timed-out proof and an unreached cover all fail the target.
$$(addprefix formal-$(1)-,$$(FORMAL_CROSSING_TASKS_$(1))): formal-$(1)-%: \
  $$(FORMAL_CROSSING_SRC_$(1)) $$(FORMAL_CROSSING_COMMON)
	@mkdir -p $$(FORMAL_CROSSING_DIR)
	@start=$$$$(date +%s); \
	cd formal/crossing && sby -f -d $$(abspath $$(FORMAL_CROSSING_DIR))/$(1)_$$* $(1).sby $$* \
	  > $$(abspath $$(FORMAL_CROSSING_DIR))/$(1)_$$*.log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-$(1) $$*: $$$$result in $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$status -ne 0 ]; then grep -E 'failed assertion|Unreached|summary|DONE' \
	  $$(abspath $$(FORMAL_CROSSING_DIR))/$(1)_$$*.log | tail -8; fi; \
	exit $$$$status
endef

$(foreach proof,$(FORMAL_CROSSING_PROOFS),$(eval $(call formal_crossing_rules,$(proof))))
