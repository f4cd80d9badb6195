PYTHON ?= python3
BUILD_DIR ?= build
MODEL_BUILD_DIR := $(BUILD_DIR)/model
MODEL_PROG_DIR ?= build/prog
MODEL_STATS_CFG ?= dv/tests/cases/cfg/sv48.json

.PHONY: model-test stats

# The round trips of the replay programs fail, rather than skip, when their
# ELF files and commit logs have not been built (make progs commits).
model-test:
	@mkdir -p $(MODEL_BUILD_DIR)
	SBT_PROG_DIR=$(MODEL_PROG_DIR) $(PYTHON) -m pytest -q -o cache_dir=$(MODEL_BUILD_DIR)/pytest_cache \
	  --junitxml=$(MODEL_BUILD_DIR)/model-test.xml model/tests

# MEASURED_PROGS and the rules that build the logs come from dv/progs.mk,
# which may be included after this file.
.SECONDEXPANSION:
stats: $$(foreach name,$$(MEASURED_PROGS),$(MODEL_PROG_DIR)/$$(name).commits)
	@test -n "$(MEASURED_PROGS)" || { echo "error: MEASURED_PROGS is empty, include dv/progs.mk" >&2; exit 1; }
	@mkdir -p $(MODEL_BUILD_DIR)
	$(PYTHON) model/sbt_model.py stats --cfg $(MODEL_STATS_CFG) \
	  $(foreach name,$(MEASURED_PROGS),$(MODEL_PROG_DIR)/$(name).commits) > $(MODEL_BUILD_DIR)/stats.txt; \
	  status=$$?; cat $(MODEL_BUILD_DIR)/stats.txt; exit $$status
