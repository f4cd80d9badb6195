FORMAL_FORMER_DIR := $(BUILD_DIR)/formal/former
FORMAL_FORMER_TASKS := take stream order progress cover
FORMAL_FORMER_SRC := formal/former/former.sby formal/former/sbt_former_formal.sv \
  rtl/encoder/sbt_former.v rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh
FORMAL_FORMER_SEEDS := 1 2 3
FORMAL_FORMER_BENCH_SRC := formal/former/tb_sbt_former_interval.sv rtl/encoder/sbt_former.v \
  dv/sva/sbt_former_interval_sva.sv

FORMAL_TARGETS += formal-former

.PHONY: formal-former formal-former-sva $(addprefix formal-former-,$(FORMAL_FORMER_TASKS))

formal-former: $(addprefix formal-former-,$(FORMAL_FORMER_TASKS)) formal-former-sva

# sby exits non-zero unless the task ends in PASS, so a failed, undecided or
# timed-out proof and an unreached cover all fail the target.
$(addprefix formal-former-,$(FORMAL_FORMER_TASKS)): formal-former-%: $(FORMAL_FORMER_SRC)
	@mkdir -p $(FORMAL_FORMER_DIR)
	@start=$$(date +%s); \
	cd formal/former && sby -f -d $(abspath $(FORMAL_FORMER_DIR))/$* former.sby $* \
	  > $(abspath $(FORMAL_FORMER_DIR))/$*.log 2>&1; status=$$?; \
	if [ $$status -eq 0 ]; then result=PASS; else result=FAIL; fi; \
	echo "formal-former $*: $$result in $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then grep -E 'failed assertion|Unreached|summary|DONE' \
	  $(abspath $(FORMAL_FORMER_DIR))/$*.log | tail -8; fi; \
	exit $$status

# The same properties as concurrent assertions, bound into the former and
# run on random traffic. A seed passes only when it prints PASS and exits
# cleanly, so a failed assertion or a crash fails.
$(FORMAL_FORMER_DIR)/sim/tb: $(FORMAL_FORMER_BENCH_SRC) rtl/include/sbt_defs.vh rtl/include/sbt_be_defs.vh
	@mkdir -p $(FORMAL_FORMER_DIR)/sim
	$(VERILATOR) --binary --timing --assert -j $(JOBS) -Irtl/include --top-module tb_sbt_former_interval \
	  -Mdir $(FORMAL_FORMER_DIR)/sim -o tb $(FORMAL_FORMER_BENCH_SRC) > $(FORMAL_FORMER_DIR)/sim/build.log 2>&1 \
	  || { tail -n 30 $(FORMAL_FORMER_DIR)/sim/build.log; exit 1; }

formal-former-sva: $(FORMAL_FORMER_DIR)/sim/tb
	@for seed in $(FORMAL_FORMER_SEEDS); do \
	  $(FORMAL_FORMER_DIR)/sim/tb +seed=$$seed > $(FORMAL_FORMER_DIR)/sim/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL)' $(FORMAL_FORMER_DIR)/sim/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(FORMAL_FORMER_DIR)/sim/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|FAIL|Assertion' $(FORMAL_FORMER_DIR)/sim/seed_$$seed.log; exit 1; fi; \
	done
