FORMAL_FUNNEL_DIR := $(BUILD_DIR)/formal/funnel
FORMAL_FUNNEL_TASKS := order layout progress flush discard start turn cover
FORMAL_FUNNEL_SRC := formal/funnel/funnel.sby formal/funnel/sbt_funnel_formal.sv \
  rtl/fabric/sbt_funnel.v rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh

FORMAL_TARGETS += formal-funnel

.PHONY: formal-funnel $(addprefix formal-funnel-,$(FORMAL_FUNNEL_TASKS))

formal-funnel: $(addprefix formal-funnel-,$(FORMAL_FUNNEL_TASKS))

# sby exits non-zero unless the task ends in PASS, so a failed, undecided or
# timed-out proof and an unreached cover all fail the target.
$(addprefix formal-funnel-,$(FORMAL_FUNNEL_TASKS)): formal-funnel-%: $(FORMAL_FUNNEL_SRC)
	@mkdir -p $(FORMAL_FUNNEL_DIR)
	@start=$$(date +%s); \
	cd formal/funnel && sby -f -d $(abspath $(FORMAL_FUNNEL_DIR))/$* funnel.sby $* \
	  > $(abspath $(FORMAL_FUNNEL_DIR))/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-funnel $*: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|Unreached|summary|DONE' \
	  $(abspath $(FORMAL_FUNNEL_DIR))/$*.log | tail -8; fi; \
	exit $$status
