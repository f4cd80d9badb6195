FORMAL_EQY_DIR := $(BUILD_DIR)/formal/eqy
FORMAL_EQY_JOBS ?= 2
FORMAL_EQY_JTC := hit index
FORMAL_EQY_JTC_SRC := formal/eqy/sbt_jtc_view.sv rtl/encoder/sbt_jtc.v rtl/include/sbt_defs.vh \
  rtl/include/sbt_be_defs.vh dv/mutants/mutants.csv scripts/mutants.py
FORMAL_EQY_BACKEND_RTL := rtl/encoder/sbt_backend.v rtl/encoder/sbt_addr.v rtl/encoder/sbt_jtc.v \
  rtl/encoder/sbt_former.v rtl/encoder/sbt_packer.v
FORMAL_EQY_BACKEND_SRC := formal/eqy/sbt_backend_lane_view.sv $(FORMAL_EQY_BACKEND_RTL) $(wildcard rtl/include/*.vh) \
  dv/mutants/mutants.csv scripts/mutants.py

FORMAL_EQY_INGRESS_SRC := formal/eqy/sbt_ingress_view.sv rtl/encoder/sbt_ingress.v $(wildcard rtl/include/*.vh) \
  dv/mutants/mutants.csv scripts/mutants.py

FORMAL_TARGETS += formal-eqy formal-eqy-m040 formal-eqy-m060

.PHONY: formal-eqy $(addprefix formal-eqy-m048-,$(FORMAL_EQY_JTC)) formal-eqy-m040 formal-eqy-m053 formal-eqy-m060

formal-eqy: $(addprefix formal-eqy-m048-,$(FORMAL_EQY_JTC))

# Gold is the checked-out cache, gate the copy with row M048 applied. eqy
# exits non-zero unless every partition is proved, so an unproved or
# undecided partition fails the target.
$(addprefix formal-eqy-m048-,$(FORMAL_EQY_JTC)): formal-eqy-m048-%: formal/eqy/sbt_jtc_%.eqy \
  $(FORMAL_EQY_JTC_SRC)
	@rm -rf $(FORMAL_EQY_DIR)/m048_$*
	@mkdir -p $(FORMAL_EQY_DIR)/m048_$*/gold
	@cp rtl/encoder/sbt_jtc.v $(FORMAL_EQY_DIR)/m048_$*/gold/
	@$(PYTHON) scripts/mutants.py apply --id M048 --out $(FORMAL_EQY_DIR)/m048_$*/gate > /dev/null
	@cp -r rtl/include $(FORMAL_EQY_DIR)/m048_$*/include
	@cp formal/eqy/sbt_jtc_view.sv formal/eqy/sbt_jtc_$*.eqy $(FORMAL_EQY_DIR)/m048_$*/
	@start=$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/m048_$* && eqy -f -j $(FORMAL_EQY_JOBS) sbt_jtc_$*.eqy > eqy.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-eqy m048 $*: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'Failed|DONE' eqy.log | tail -8; fi; \
	exit $$status

# Gold is the checked-out back end, gate the copy with row M040 applied.
# Only sbt_backend.v differs, so the gate reads the other units from gold.
# The cache partition takes about five minutes of PDR.
formal-eqy-m040: formal/eqy/sbt_backend_lane.eqy $(FORMAL_EQY_BACKEND_SRC)
	@rm -rf $(FORMAL_EQY_DIR)/m040
	@mkdir -p $(FORMAL_EQY_DIR)/m040/gold
	@cp $(FORMAL_EQY_BACKEND_RTL) $(FORMAL_EQY_DIR)/m040/gold/
	@$(PYTHON) scripts/mutants.py apply --id M040 --out $(FORMAL_EQY_DIR)/m040/gate > /dev/null
	@cp -r rtl/include $(FORMAL_EQY_DIR)/m040/include
	@cp formal/eqy/sbt_backend_lane_view.sv formal/eqy/sbt_backend_lane.eqy $(FORMAL_EQY_DIR)/m040/
	@start=$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/m040 && eqy -f -j $(FORMAL_EQY_JOBS) sbt_backend_lane.eqy > eqy.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-eqy m040 lane: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'Failed|Could not|DONE' eqy.log | tail -8; fi; \
	exit $$status

# Gold is the checked-out back end, gate the copy with row M053 applied. The
# induction fails, so the target is not part of make formal.
formal-eqy-m053: formal/eqy/sbt_backend_last.eqy formal/eqy/sbt_backend_pass_view.sv $(FORMAL_EQY_BACKEND_SRC)
	@rm -rf $(FORMAL_EQY_DIR)/m053
	@mkdir -p $(FORMAL_EQY_DIR)/m053/gold
	@cp $(FORMAL_EQY_BACKEND_RTL) $(FORMAL_EQY_DIR)/m053/gold/
	@$(PYTHON) scripts/mutants.py apply --id M053 --out $(FORMAL_EQY_DIR)/m053/gate > /dev/null
	@cp -r rtl/include $(FORMAL_EQY_DIR)/m053/include
	@cp formal/eqy/sbt_backend_pass_view.sv formal/eqy/sbt_backend_last.eqy $(FORMAL_EQY_DIR)/m053/
	@start=$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/m053 && eqy -f -j $(FORMAL_EQY_JOBS) sbt_backend_last.eqy > eqy.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-eqy m053 last: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'Failed|Could not|DONE' eqy.log | tail -8; fi; \
	exit $$status

# Gold is the checked-out ingress, gate the copy with row M060 applied.
formal-eqy-m060: formal/eqy/sbt_ingress_valid.eqy $(FORMAL_EQY_INGRESS_SRC)
	@rm -rf $(FORMAL_EQY_DIR)/m060
	@mkdir -p $(FORMAL_EQY_DIR)/m060/gold
	@cp rtl/encoder/sbt_ingress.v $(FORMAL_EQY_DIR)/m060/gold/
	@$(PYTHON) scripts/mutants.py apply --id M060 --out $(FORMAL_EQY_DIR)/m060/gate > /dev/null
	@cp -r rtl/include $(FORMAL_EQY_DIR)/m060/include
	@cp formal/eqy/sbt_ingress_view.sv formal/eqy/sbt_ingress_valid.eqy $(FORMAL_EQY_DIR)/m060/
	@start=$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/m060 && eqy -f -j $(FORMAL_EQY_JOBS) sbt_ingress_valid.eqy > eqy.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-eqy m060 valid: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'Failed|Could not|DONE' eqy.log | tail -8; fi; \
	exit $$status
