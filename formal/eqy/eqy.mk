FORMAL_EQY_DIR := $(BUILD_DIR)/formal/eqy
FORMAL_EQY_JOBS ?= 2
FORMAL_EQY_COMMON := $(wildcard rtl/include/*.vh) dv/mutants/mutants.csv scripts/mutants.py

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

# M004 AND M017
# M004 is proved through a view that masks each lane's partial map with its
# valid bit.
$(eval $(call eqy_proof,m004,M004,formal/eqy/sbt_bmap_m004.eqy,formal/eqy/sbt_bmap_m004_view.sv,rtl/encoder/sbt_bmap.v))

# M017 drops a reset, so the gate's last-burst index and end flags can
# differ from gold in the first two cycles after each reset. It is proved by
# a SymbiYosys miter of both copies from reset rather than by eqy, because
# the proof needs the writer's input protocol as assumptions.
# Both copies are read in one run, so the gate's module is renamed, and the
# recipe checks that the rename took.
FORMAL_EQY_M017_DIR := $(FORMAL_EQY_DIR)/m017
FORMAL_EQY_M017_RTL := rtl/fabric/sbt_axi_writer.v rtl/fabric/sbt_axi_count.v

.PHONY: formal-eqy-m017

formal-eqy-m017: formal/eqy/sbt_axi_m017.sby formal/eqy/sbt_axi_m017_miter.sv \
  $(FORMAL_EQY_M017_RTL) $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_EQY_M017_DIR)
	@mkdir -p $(FORMAL_EQY_M017_DIR)/gold
	@cp $(FORMAL_EQY_M017_RTL) $(FORMAL_EQY_M017_DIR)/gold/
	@$(PYTHON) scripts/mutants.py apply --id M017 --out $(FORMAL_EQY_M017_DIR)/gate > /dev/null
	@sed -i 's/^module sbt_axi_writer (/module sbt_axi_writer_gate (/' \
	  $(FORMAL_EQY_M017_DIR)/gate/sbt_axi_writer.v
	@grep -q '^module sbt_axi_writer_gate (' $(FORMAL_EQY_M017_DIR)/gate/sbt_axi_writer.v || \
	  { echo "formal-eqy-m017: the gate module was not renamed" >&2; exit 1; }
	@cp -r rtl/include $(FORMAL_EQY_M017_DIR)/include
	@cp formal/eqy/sbt_axi_m017.sby formal/eqy/sbt_axi_m017_miter.sv $(FORMAL_EQY_M017_DIR)/
	@start=$$(date +%s); \
	cd $(FORMAL_EQY_M017_DIR) && sby -f sbt_axi_m017.sby > sby.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-eqy-m017: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|summary|DONE' sby.log | tail -8; fi; \
	exit $$status

FORMAL_TARGETS += formal-eqy-m004 formal-eqy-m017

# M048 is proved through two views of the cache, its hits alone and its
# indices under their hits.
$(eval $(call eqy_proof,m048-hit,M048,formal/eqy/sbt_jtc_hit.eqy,formal/eqy/sbt_jtc_view.sv,rtl/encoder/sbt_jtc.v))
$(eval $(call eqy_proof,m048-index,M048,formal/eqy/sbt_jtc_index.eqy,formal/eqy/sbt_jtc_view.sv,rtl/encoder/sbt_jtc.v))

$(eval $(call eqy_proof,m060,M060,formal/eqy/sbt_ingress_valid.eqy,formal/eqy/sbt_ingress_view.sv,rtl/encoder/sbt_ingress.v))

# M079 is proved at two harts, where the changed replication is elaborated.
# At eight harts the line has no bits.
$(eval $(call eqy_proof,m079,M079,formal/eqy/sbt_regs_m079.eqy,,rtl/fabric/sbt_regs.v))

.PHONY: formal-eqy
FORMAL_TARGETS += formal-eqy formal-eqy-m060 formal-eqy-m079

formal-eqy: formal-eqy-m048-hit formal-eqy-m048-index

# FIFO READ STAGE
# M100 changes the reset of the FIFO's read stage, whose two clocks eqy
# cannot model. It is proved by a SymbiYosys miter of the FIFO and the
# mutated copy from reset, at full size, with the clocks turned into load
# enables. The gate copy is the mutated file with its module renamed. The
# arguments are the row in lower case and the row.
FORMAL_MITER_SRC := formal/eqy/sbt_fifo_miter.sby formal/eqy/sbt_fifo_miter.sv \
  formal/eqy/fakeregfile_miter.v formal/common/sbt_clock_enable_map.v \
  formal/common/sbt_sync_cell_meta.v rtl/lib/sbt_reset_sync.v rtl/lib/sbt_reset_bridge.v \
  rtl/lib/sbt_ram_2c.v rtl/fabric/sbt_enc_fifo.v rtl/include/sbt_defs.vh \
  rtl/include/sbt_fab_defs.vh

define fifo_miter_proof
.PHONY: formal-miter-$(1)

formal-miter-$(1): $(FORMAL_MITER_SRC) $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_EQY_DIR)/miter-$(1)
	@mkdir -p $(FORMAL_EQY_DIR)/miter-$(1)/gate
	@$(PYTHON) scripts/mutants.py apply --id $(2) --out $(FORMAL_EQY_DIR)/miter-$(1)/gate > /dev/null
	@sed 's/^module sbt_enc_fifo (/module sbt_enc_fifo_gate (/' \
	  $(FORMAL_EQY_DIR)/miter-$(1)/gate/sbt_enc_fifo.v > $(FORMAL_EQY_DIR)/miter-$(1)/sbt_enc_fifo_gate.v
	@grep -q '^module sbt_enc_fifo_gate (' $(FORMAL_EQY_DIR)/miter-$(1)/sbt_enc_fifo_gate.v \
	  || { echo "formal-miter-$(1): FAIL, the gate module was not renamed"; exit 1; }
	@cp $(FORMAL_MITER_SRC) $(FORMAL_EQY_DIR)/miter-$(1)/
	@start=$$$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/miter-$(1) && sby -f sbt_fifo_miter.sby $(1) > sby.log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-miter-$(1): $$$$result in $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$status -ne 0 ]; then grep -E 'failed assertion|summary|DONE' sby.log | tail -8; fi; \
	exit $$$$status
endef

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

$(eval $(call fifo_miter_proof,m100,M100))

FORMAL_TARGETS += formal-miter-m100

# Each miter holds two copies of the changed unit and of the units that read
# it, with the units that see the same inputs in both copies removed and
# driven from shared inputs. The copies leave one reset together, and the
# flops without a reset power up alike in both. The induction asserts every
# register equal in both copies, or equal under the valid bit it is read
# with, so one step closes it.
FORMAL_MITER_BACKEND_RTL := rtl/encoder/sbt_backend.v rtl/encoder/sbt_trim.v rtl/encoder/sbt_addr.v rtl/encoder/sbt_jtc.v \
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

# RESET HANDSHAKE ROWS
# M094 restarts the bridge's hold count at all ones when the peer's seen
# flag is sampled high, so the count wraps to zero on its next step. It is
# not equivalent. The lag task proves that the gate never comes up before
# gold, that the two match while the peer's flag stays low from reset, and
# that otherwise the gate comes up exactly one cycle after gold unless the
# flag rises again in between. The difference task covers that case.
$(eval $(call miter_proof,m094-lag,M094,formal/eqy/sbt_bridge_m094.sby,formal/eqy/sbt_bridge_m094_miter.sv,rtl/lib/sbt_reset_bridge.v rtl/lib/sbt_sync_cell.v,sbt_reset_bridge))

FORMAL_TARGETS += formal-miter-m094-lag

# M074 drops the reset of the back end's idle flop. The miter holds both
# copies of the back-end unit and of the FIFO that reads its idle directly
# and through enc_idle, with the two clocks as load enables. The queues and
# the back end see the same inputs in both copies and are removed. The
# gate's idle differs only until the first core edge out of reset, and the
# busy and acknowledge flags that it sets for one cycle reach the read side
# only while the write side's up level there is low, so every FIFO output
# matches gold.
# Its synchronizers choose a late bit's value from the input alone, so
# twins that sample the same input resolve alike even where they sampled
# different values earlier.
FORMAL_MITER_M074_SRC := formal/eqy/sbt_enc_back_m074_miter.sv formal/eqy/sbt_enc_back_stubs.v \
  formal/eqy/sbt_enc_m07_ram.v formal/eqy/sbt_enc_m07_sync.v formal/common/sbt_clock_enable_map.v \
  rtl/lib/sbt_reset_sync.v rtl/lib/sbt_reset_bridge.v rtl/lib/sbt_ram_2c.v rtl/fabric/sbt_enc_fifo.v

$(eval $(call miter_proof,m074,M074,formal/eqy/sbt_enc_back_m074.sby,$(FORMAL_MITER_M074_SRC),rtl/encoder/sbt_enc_back.v,sbt_enc_back))

# M075 resets the unit's delayed fabric reset to 1, so the back end of the
# gate alone is cleared at the first core edge out of reset. The back task
# holds both copies of the unit with the queues removed and shows that
# every output matches gold at every step, with the pipeline registers that
# gold loads in that edge matching again one stage an edge once both copies
# leave the clears that follow. Its inputs in the first two edges are those
# that the FIFO reset lemma proves and the queue task shows for the queues.
# The back task closes by induction over two steps with bitwuzla, in about
# seven minutes. Yices did not finish it within the time limit.
FORMAL_MITER_M075_SRC := formal/eqy/sbt_enc_back_m075_miter.sv formal/eqy/sbt_enc_back_m075_queues.sv \
  rtl/encoder/sbt_evq.v rtl/encoder/sbt_bq.v rtl/lib/sbt_ram_rf.v rtl/lib/sim/fakeregfile_64x64.v \
  $(FORMAL_MITER_BACKEND_RTL)

$(eval $(call miter_proof,m075,M075,formal/eqy/sbt_enc_back_m075.sby,$(FORMAL_MITER_M075_SRC),rtl/encoder/sbt_enc_back.v,sbt_enc_back))

# The FIFO task takes the whole FIFO with both bridges mutated, on both
# clocks at any ratio from 0.4 to 2.5 and any phase, with an idle encoder
# and inputs that change only after an edge of their own clock. It covers a
# difference at hart_enable, fifo_done and ovf_count after a short reset of
# one domain alone, so the lag reaches the ports that STATUS.IDLE, OVF_COUNT
# and the restart are read from. The target passes when all three are
# reached, which shows the row is not equivalent at the fabric.
FORMAL_MITER_M094_DIR := $(FORMAL_EQY_DIR)/miter-m094
FORMAL_MITER_M094_RTL := rtl/lib/sbt_reset_sync.v rtl/lib/sbt_reset_bridge.v rtl/lib/sbt_ram_2c.v \
  rtl/fabric/sbt_enc_fifo.v
FORMAL_MITER_M094_SRC := formal/eqy/sbt_fifo_m094.sby formal/eqy/sbt_fifo_m094_miter.sv \
  formal/eqy/fakeregfile_m094.v formal/common/sbt_tick_ratio.sv formal/common/sbt_clock_enable_map.v \
  formal/common/sbt_sync_cell_meta.v

.PHONY: formal-miter-m094

formal-miter-m094: $(FORMAL_MITER_M094_SRC) $(FORMAL_MITER_M094_RTL) $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_MITER_M094_DIR)
	@mkdir -p $(FORMAL_MITER_M094_DIR)/gold $(FORMAL_MITER_M094_DIR)/gate
	@cp $(FORMAL_MITER_M094_RTL) $(FORMAL_MITER_M094_DIR)/gold/
	@$(PYTHON) scripts/mutants.py apply --id M094 --out $(FORMAL_MITER_M094_DIR)/gate > /dev/null
	@sed 's/^module sbt_reset_bridge (/module sbt_reset_bridge_gate (/' \
	  $(FORMAL_MITER_M094_DIR)/gate/sbt_reset_bridge.v > $(FORMAL_MITER_M094_DIR)/gate/sbt_reset_bridge_gate.v
	@sed -e 's/^module sbt_enc_fifo (/module sbt_enc_fifo_gate (/' \
	  -e 's/^  sbt_reset_bridge u_\(wr\|rd\)_bridge (/  sbt_reset_bridge_gate u_\1_bridge (/' \
	  rtl/fabric/sbt_enc_fifo.v > $(FORMAL_MITER_M094_DIR)/gate/sbt_enc_fifo_gate.v
	@grep -q '^module sbt_reset_bridge_gate (' $(FORMAL_MITER_M094_DIR)/gate/sbt_reset_bridge_gate.v \
	  && [ $$(grep -c '^  sbt_reset_bridge_gate u_' $(FORMAL_MITER_M094_DIR)/gate/sbt_enc_fifo_gate.v) -eq 2 ] \
	  || { echo "formal-miter-m094: FAIL, the gate modules were not renamed"; exit 1; }
	@cp -r rtl/include $(FORMAL_MITER_M094_DIR)/include
	@cp $(FORMAL_MITER_M094_SRC) $(FORMAL_MITER_M094_DIR)/
	@start=$$(date +%s); \
	cd $(FORMAL_MITER_M094_DIR) && sby -j 1 -f sbt_fifo_m094.sby > sby.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-miter-m094: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'unreached|summary|DONE' sby.log | tail -8; fi; \
	exit $$status

FORMAL_TARGETS += formal-miter-m094


# FIFO RESET LEMMA
# Two copies of the unchanged FIFO from one reset, whose write valid, data,
# entry flag and back-end idle may differ while the core reset lasts and
# until the first core edge after it. The outputs, the macro's write inputs
# and every flop but the registered idle match at every step, so the FIFO
# ignores those inputs there. The encoder idle is shared. The lemma also
# proves that hart_enable is low and fifo_free zero until the third core
# edge out of reset, and fabric_reset high until the second.
FORMAL_LEMMA_FIFO_DIR := $(FORMAL_EQY_DIR)/lemma-fifo-reset
FORMAL_LEMMA_FIFO_SRC := formal/eqy/sbt_fifo_reset_lemma.sby formal/eqy/sbt_fifo_reset_lemma.sv \
  formal/eqy/fakeregfile_lemma.v formal/common/sbt_clock_enable_map.v \
  formal/common/sbt_sync_cell_meta.v rtl/lib/sbt_reset_sync.v rtl/lib/sbt_reset_bridge.v \
  rtl/lib/sbt_ram_2c.v rtl/fabric/sbt_enc_fifo.v rtl/include/sbt_defs.vh \
  rtl/include/sbt_fab_defs.vh

.PHONY: formal-lemma-fifo-reset

formal-lemma-fifo-reset: $(FORMAL_LEMMA_FIFO_SRC)
	@rm -rf $(FORMAL_LEMMA_FIFO_DIR)
	@mkdir -p $(FORMAL_LEMMA_FIFO_DIR)
	@cp $(FORMAL_LEMMA_FIFO_SRC) $(FORMAL_LEMMA_FIFO_DIR)/
	@start=$$(date +%s); \
	cd $(FORMAL_LEMMA_FIFO_DIR) && sby -j 1 -f sbt_fifo_reset_lemma.sby > sby.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-lemma-fifo-reset: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|summary|DONE' sby.log | tail -8; fi; \
	exit $$status

FORMAL_TARGETS += formal-lemma-fifo-reset

# M085 starts the timebase's upper half at all ones. The state task proves
# that time_count differs from gold only in the cycle after the first core
# edge out of reset and that every flop matches from the second edge on.
# The difference task covers that cycle.
$(eval $(call miter_proof,m085-unit,M085,formal/eqy/sbt_timebase_m085.sby,formal/eqy/sbt_timebase_m085_miter.sv,rtl/encoder/sbt_timebase.v rtl/lib/sbt_sync_cell.v,sbt_timebase))

FORMAL_TARGETS += formal-miter-m074 formal-miter-m075 formal-miter-m085-unit

# The full proof takes the mutated timebase and the unit that reads it, the
# front end, with its barrier queue. The front end samples time_count on
# every cycle and carries it four stages to the queue, and nothing else reads
# it. Every flop of both copies is asserted equal, apart from the timestamp
# stages, which may differ only while the control stage beside them is empty,
# and the queue's macro pins match at every step. The flop list is taken
# from the elaborated units by a helper script before the proof runs.
FORMAL_MITER_M085_DIR := $(FORMAL_EQY_DIR)/miter-m085
FORMAL_MITER_M085_RTL := rtl/lib/sbt_sync_cell.v rtl/encoder/sbt_timebase.v rtl/encoder/sbt_frontend.v \
  rtl/encoder/sbt_ingress.v rtl/encoder/sbt_filter.v rtl/encoder/sbt_sync.v rtl/encoder/sbt_sync_count.v \
  rtl/encoder/sbt_ras.v rtl/encoder/sbt_bmap.v rtl/encoder/sbt_items.v rtl/encoder/sbt_bq.v rtl/lib/sbt_ram_rf.v \
  rtl/lib/sim/fakeregfile_64x64.v
FORMAL_MITER_M085_SRC := formal/eqy/sbt_frontend_m085.sby formal/eqy/sbt_frontend_m085_miter.sv \
  formal/eqy/sbt_frontend_m085_pairs.py

.PHONY: formal-miter-m085

formal-miter-m085: $(FORMAL_MITER_M085_SRC) $(FORMAL_MITER_M085_RTL) $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_MITER_M085_DIR)
	@mkdir -p $(FORMAL_MITER_M085_DIR)/gold $(FORMAL_MITER_M085_DIR)/gate
	@cp $(FORMAL_MITER_M085_RTL) $(FORMAL_MITER_M085_DIR)/gold/
	@$(PYTHON) scripts/mutants.py apply --id M085 --out $(FORMAL_MITER_M085_DIR)/gate > /dev/null
	@sed 's/^module sbt_timebase (/module sbt_timebase_gate (/' $(FORMAL_MITER_M085_DIR)/gate/sbt_timebase.v \
	  > $(FORMAL_MITER_M085_DIR)/gate/sbt_timebase_gate.v
	@grep -q '^module sbt_timebase_gate (' $(FORMAL_MITER_M085_DIR)/gate/sbt_timebase_gate.v \
	  || { echo "formal-miter-m085: FAIL, the gate module was not renamed"; exit 1; }
	@cp -r rtl/include $(FORMAL_MITER_M085_DIR)/include
	@cp formal/eqy/sbt_frontend_m085.sby formal/eqy/sbt_frontend_m085_miter.sv $(FORMAL_MITER_M085_DIR)/
	@$(PYTHON) formal/eqy/sbt_frontend_m085_pairs.py --rtl $(FORMAL_MITER_M085_DIR)/gold \
	  --include $(FORMAL_MITER_M085_DIR)/include --out $(FORMAL_MITER_M085_DIR)/sbt_frontend_m085_pairs.svh \
	  > $(FORMAL_MITER_M085_DIR)/pairs.log 2>&1 \
	  || { echo "formal-miter-m085: FAIL, no flop list"; cat $(FORMAL_MITER_M085_DIR)/pairs.log; exit 1; }
	@start=$$(date +%s); \
	cd $(FORMAL_MITER_M085_DIR) && sby -j 1 -f sbt_frontend_m085.sby > sby.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-miter-m085: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|summary|DONE' sby.log | tail -8; fi; \
	exit $$status

FORMAL_TARGETS += formal-miter-m085

# DATA UNIT
# M104 resets the data unit's delayed fabric reset to 1, so the gate alone
# is cleared at the first core edge out of reset. Every flop with a clear
# still holds its reset value then, and the only input that the clear
# ignores is dp_take, which the back end's flop holds at zero until that
# edge. The miter proves every output, macro pin and flop of both copies
# equal by induction over one step, in about 35 s with bitwuzla. The
# register-file macros are removed and both copies read the same free
# data.
FORMAL_MITER_M104_SRC := formal/eqy/sbt_enc_data_m104_miter.sv rtl/encoder/sbt_dq.v rtl/encoder/sbt_dcmp.v \
  rtl/encoder/sbt_trim.v rtl/lib/sbt_ram_rf.v rtl/lib/sim/fakeregfile_64x64.v

$(eval $(call miter_proof,m104,M104,formal/eqy/sbt_enc_data_m104.sby,$(FORMAL_MITER_M104_SRC),rtl/encoder/sbt_enc_data.v,sbt_enc_data))

FORMAL_TARGETS += formal-miter-m104

# ITEM STAGE
# M116 and M118 reset valid or traced bits of the front end's item stage to
# ones. Each miter holds two copies of the front end, the gate's with the
# mutated item stage, on shared inputs from one reset. Every flop is
# asserted equal, apart from the few that carry the ones, which match again
# by the third core edge and whose readers are shown to ignore them before
# then. The flop list is taken from the elaborated front end before the
# proof runs. The arguments are the row in lower case, the row and the flops
# compared under their own condition.
FORMAL_MITER_ITEMS_RTL := rtl/encoder/sbt_frontend.v rtl/encoder/sbt_ingress.v rtl/encoder/sbt_filter.v \
  rtl/encoder/sbt_sync.v rtl/encoder/sbt_sync_count.v rtl/encoder/sbt_ras.v rtl/encoder/sbt_bmap.v \
  rtl/encoder/sbt_items.v
FORMAL_MITER_ITEMS_SRC := formal/eqy/sbt_items_m116_m118_miter.sv formal/eqy/sbt_items_m116_m118_pairs.py

define items_miter_proof
.PHONY: formal-miter-$(1)

formal-miter-$(1): formal/eqy/sbt_items_$(1).sby $(FORMAL_MITER_ITEMS_SRC) $(FORMAL_MITER_ITEMS_RTL) \
  $(FORMAL_EQY_COMMON)
	@rm -rf $(FORMAL_EQY_DIR)/miter-$(1)
	@mkdir -p $(FORMAL_EQY_DIR)/miter-$(1)/gold $(FORMAL_EQY_DIR)/miter-$(1)/gate
	@cp $(FORMAL_MITER_ITEMS_RTL) $(FORMAL_EQY_DIR)/miter-$(1)/gold/
	@$(PYTHON) scripts/mutants.py apply --id $(2) --out $(FORMAL_EQY_DIR)/miter-$(1)/gate > /dev/null
	@sed 's/^module sbt_items (/module sbt_items_gate (/' $(FORMAL_EQY_DIR)/miter-$(1)/gate/sbt_items.v \
	  > $(FORMAL_EQY_DIR)/miter-$(1)/gate/sbt_items_gate.v
	@sed -e 's/^module sbt_frontend (/module sbt_frontend_gate (/' \
	  -e 's/^  sbt_items u_items (/  sbt_items_gate u_items (/' \
	  rtl/encoder/sbt_frontend.v > $(FORMAL_EQY_DIR)/miter-$(1)/gate/sbt_frontend_gate.v
	@grep -q '^module sbt_items_gate (' $(FORMAL_EQY_DIR)/miter-$(1)/gate/sbt_items_gate.v \
	  && grep -q '^  sbt_items_gate u_items (' $(FORMAL_EQY_DIR)/miter-$(1)/gate/sbt_frontend_gate.v \
	  || { echo "formal-miter-$(1): FAIL, the gate modules were not renamed"; exit 1; }
	@cp -r rtl/include $(FORMAL_EQY_DIR)/miter-$(1)/include
	@cp formal/eqy/sbt_items_$(1).sby formal/eqy/sbt_items_m116_m118_miter.sv $(FORMAL_EQY_DIR)/miter-$(1)/
	@$(PYTHON) formal/eqy/sbt_items_m116_m118_pairs.py --rtl $(FORMAL_EQY_DIR)/miter-$(1)/gold \
	  --include $(FORMAL_EQY_DIR)/miter-$(1)/include --out $(FORMAL_EQY_DIR)/miter-$(1)/sbt_items_m116_m118_pairs.svh \
	  --own $(3) > $(FORMAL_EQY_DIR)/miter-$(1)/pairs.log 2>&1 \
	  || { echo "formal-miter-$(1): FAIL, no flop list"; cat $(FORMAL_EQY_DIR)/miter-$(1)/pairs.log; exit 1; }
	@start=$$$$(date +%s); \
	cd $(FORMAL_EQY_DIR)/miter-$(1) && sby -j 1 -f sbt_items_$(1).sby > sby.log 2>&1; status=$$$$?; \
	if [ $$$$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-miter-$(1): $$$$result in $$$$(( $$$$(date +%s) - start )) s"; \
	if [ $$$$status -ne 0 ]; then grep -E 'failed assertion|summary|DONE' sby.log | tail -8; fi; \
	exit $$$$status
endef

$(eval $(call items_miter_proof,m116,M116,u_items.sbt_itm_valid_s3 u_items.sbt_itm_valid_s4))
$(eval $(call items_miter_proof,m118,M118,u_items.sbt_itm_traced_s5 u_items.sbt_itm_traced_s6 u_items.sbt_itm_lane_items_s7 u_items.sbt_itm_dq_data_s7 dq_data))

FORMAL_TARGETS += formal-miter-m116 formal-miter-m118
