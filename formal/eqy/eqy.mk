FORMAL_EQY_DIR := $(BUILD_DIR)/formal/eqy
FORMAL_EQY_JOBS ?= 2
FORMAL_EQY_COMMON := $(wildcard rtl/include/*.vh) dv/mutants/mutants.csv scripts/mutants.py
FORMAL_EQY_BACKEND_RTL := rtl/encoder/sbt_backend.v rtl/encoder/sbt_addr.v rtl/encoder/sbt_jtc.v \
  rtl/encoder/sbt_former.v rtl/encoder/sbt_packer.v

# PROOF OF ONE ROW
# Gold is the checked-out RTL, gate a copy with the row applied, and only
# the mutated file differs, so the gate reads the other files from gold.
# eqy exits non-zero unless every partition is proved, so an unproved or
# undecided partition fails the target. The arguments are the target
# name, the row, the eqy file, the view and the gold RTL.
define eqy_proof
.PHONY: formal-eqy-$(1)

formal-eqy-$(1): $(3) $(4) $(5) $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_EQY_DIR)/$(1)
	@mkdir -p $(FORMAL_EQY_DIR)/$(1)/gold
	@cp $(5) $(FORMAL_EQY_DIR)/$(1)/gold/
	@$(PYTHON) scripts/mutants.py apply --id $(2) --out $(FORMAL_EQY_DIR)/$(1)/gate > /dev/null
	@cp -r rtl/include $(FORMAL_EQY_DIR)/$(1)/include
	@cp $(3) $(4) $(FORMAL_EQY_DIR)/$(1)/
	@start=$$$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/$(1) && eqy -f -j $(FORMAL_EQY_JOBS) $(notdir $(3)) > eqy.log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-eqy-$(1): $$$$result in $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$status -ne 0 ]; then grep -E 'Failed|Could not|DONE' eqy.log | tail -8; fi; \
	exit $$$$status
endef

# M048 is proved through two views of the cache, its hits alone and its
# indices under their hits.
$(eval $(call eqy_proof,m048-hit,M048,formal/eqy/sbt_jtc_hit.eqy,formal/eqy/sbt_jtc_view.sv,rtl/encoder/sbt_jtc.v))
$(eval $(call eqy_proof,m048-index,M048,formal/eqy/sbt_jtc_index.eqy,formal/eqy/sbt_jtc_view.sv,rtl/encoder/sbt_jtc.v))

# The cache partition of M040 took about five minutes of PDR once, and
# since the last changes to the back end PDR has not closed it
# within its limit, so it is not part of make formal. The row is proved by
# formal-miter-m040 below.
$(eval $(call eqy_proof,m040,M040,formal/eqy/sbt_backend_lane.eqy,formal/eqy/sbt_backend_lane_view.sv,$(FORMAL_EQY_BACKEND_RTL)))

# The induction of M053 fails, so it is not part of make formal. The row is
# proved by formal-miter-m053 below.
$(eval $(call eqy_proof,m053,M053,formal/eqy/sbt_backend_last.eqy,formal/eqy/sbt_backend_pass_view.sv,$(FORMAL_EQY_BACKEND_RTL)))

$(eval $(call eqy_proof,m060,M060,formal/eqy/sbt_ingress_valid.eqy,formal/eqy/sbt_ingress_view.sv,rtl/encoder/sbt_ingress.v))

# M079 is proved at two harts, where the changed replication is elaborated.
# At eight harts the line has no bits.
$(eval $(call eqy_proof,m079,M079,formal/eqy/sbt_regs_m079.eqy,,rtl/fabric/sbt_regs.v))

.PHONY: formal-eqy
FORMAL_TARGETS += formal-eqy formal-eqy-m060 formal-eqy-m079

formal-eqy: formal-eqy-m048-hit formal-eqy-m048-index

# MITER OF ONE ROW
# Gold is the checked-out RTL and gate a copy with the row applied, whose
# mutated module is renamed so that one proof reads both copies. sby runs
# one process at a time and exits non-zero unless every task ends in PASS,
# so a failed, undecided or timed-out proof fails the target. The arguments
# are the target name, the row, the sby file, the proof sources, the gold
# RTL and the mutated module.
define miter_proof
.PHONY: formal-miter-$(1)

formal-miter-$(1): $(3) $(4) $(5) $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_EQY_DIR)/miter-$(1)
	@mkdir -p $(FORMAL_EQY_DIR)/miter-$(1)/gold $(FORMAL_EQY_DIR)/miter-$(1)/gate
	@cp $(5) $(FORMAL_EQY_DIR)/miter-$(1)/gold/
	@$(PYTHON) scripts/mutants.py apply --id $(2) --out $(FORMAL_EQY_DIR)/miter-$(1)/gate > /dev/null
	@sed 's/^module $(6) (/module $(6)_gate (/' $(FORMAL_EQY_DIR)/miter-$(1)/gate/$(6).v \
	  > $(FORMAL_EQY_DIR)/miter-$(1)/gate/$(6)_gate.v
	@cp -r rtl/include $(FORMAL_EQY_DIR)/miter-$(1)/include
	@cp $(3) $(4) $(FORMAL_EQY_DIR)/miter-$(1)/
	@start=$$$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/miter-$(1) && sby -j 1 -f $(notdir $(3)) > sby.log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-miter-$(1): $$$$result in $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$status -ne 0 ]; then grep -E 'failed assertion|summary|DONE' sby.log | tail -8; fi; \
	exit $$$$status
endef

# Each miter holds two copies of the changed unit and of the units that read
# it, with the units that see the same inputs in both copies removed and
# driven from shared inputs. The copies leave one reset together, and the
# flops without a reset power up alike in both. The induction asserts every
# register equal in both copies, or equal under the valid bit it is read
# with, so one step closes it.
FORMAL_MITER_BACKEND_RTL := rtl/encoder/sbt_backend.v rtl/encoder/sbt_addr.v rtl/encoder/sbt_jtc.v \
  rtl/encoder/sbt_former.v rtl/encoder/sbt_packer.v

# M040 is proved in two tasks. The cache task shows that the cache reads the
# lookup and target of an op only under its valid bit, and the back-end task
# compares the cache's inputs in that way and removes the cache.
$(eval $(call miter_proof,m040,M040,formal/eqy/sbt_backend_m040.sby,formal/eqy/sbt_backend_m040_miter.sv formal/eqy/sbt_jtc_lookup_miter.sv,$(FORMAL_MITER_BACKEND_RTL),sbt_backend))

# The last flags of M053 reach neither the compressor nor the cache, so
# their inputs are compared exactly and both are removed with the packer.
$(eval $(call miter_proof,m053,M053,formal/eqy/sbt_backend_m053.sby,formal/eqy/sbt_backend_m053_miter.sv,$(FORMAL_MITER_BACKEND_RTL),sbt_backend))

$(eval $(call miter_proof,m066,M066,formal/eqy/sbt_sync_m066.sby,formal/eqy/sbt_sync_m066_miter.sv formal/eqy/sbt_sync_view.sv,rtl/encoder/sbt_sync.v rtl/encoder/sbt_sync_count.v,sbt_sync))

FORMAL_TARGETS += formal-miter-m040 formal-miter-m053 formal-miter-m066
