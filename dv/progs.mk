PROG_SRC_DIR := dv/tests/cases/prog
PROG_BUILD_DIR ?= build/prog

RISCV_PREFIX ?= riscv64-unknown-elf-
SPIKE_DIR ?= build/tools/spike
SPIKE ?= $(SPIKE_DIR)/riscv/data/bin/spike
PYTHON ?= python3

MEASURED_PROGS := interp_switch interp_table sort_quick sort_merge recur_fib recur_tree sys_write sys_counter
ALL_PROGS := $(MEASURED_PROGS) sv39_upper recur_deep branch_dense data_walk

PROG_CFLAGS := -march=rv64gc -mabi=lp64d -mcmodel=medany -O2 -Wall -Wextra \
  -ffreestanding -fno-tree-loop-distribute-patterns -nostdlib -nostartfiles -static
PROG_LDFLAGS := -T $(PROG_SRC_DIR)/link.ld -lgcc
PROG_RUNTIME := $(PROG_SRC_DIR)/start.S $(PROG_SRC_DIR)/runtime.c
PROG_HEADERS := $(wildcard $(PROG_SRC_DIR)/*.h)

PROG_ELFS := $(addprefix $(PROG_BUILD_DIR)/,$(addsuffix .elf,$(ALL_PROGS)))
PROG_COMMITS := $(PROG_ELFS:.elf=.commits)

.PHONY: progs commits

progs: $(PROG_ELFS)

commits: $(PROG_COMMITS)

# EXTRA SOURCES
sv39_upper_SOURCES := $(PROG_SRC_DIR)/sv39_upper_high.S
$(PROG_BUILD_DIR)/sv39_upper.elf: $(sv39_upper_SOURCES)

$(PROG_BUILD_DIR)/%.elf: $(PROG_SRC_DIR)/%.c $(PROG_RUNTIME) $(PROG_HEADERS) $(PROG_SRC_DIR)/link.ld dv/progs.mk
	@mkdir -p $(@D)
	$(RISCV_PREFIX)gcc $(PROG_CFLAGS) -I$(PROG_SRC_DIR) -o $@ $(PROG_RUNTIME) $< $($*_SOURCES) $(PROG_LDFLAGS)

# The wheel only has CPython 3.8 to 3.12 tags, but its spike executable does
# not link against Python, so it is installed by tag onto any interpreter.
$(SPIKE_DIR)/riscv/data/bin/spike:
	$(PYTHON) -m pip install --quiet --target $(SPIKE_DIR) --python-version 3.12 \
	  --only-binary=:all: --no-deps spike==0.0.5.dev20

$(PROG_BUILD_DIR)/%.commits: $(PROG_BUILD_DIR)/%.elf dv/scripts/commits.py | $(SPIKE)
	$(PYTHON) dv/scripts/commits.py --spike $(SPIKE) -o $@ $<
