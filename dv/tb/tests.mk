BUILD_DIR ?= build
PYTHON ?= python3
VERILATOR ?= verilator
JOBS ?= 2
TB_BUILD_JOBS ?= $(JOBS)

TB_DIR := $(BUILD_DIR)/tb
TB_PROG_DIR ?= build/prog
TB_CFG_DIR ?= dv/tests/cases/cfg
TB_RTL_LIST_enc ?= rtl/sbt_encoder.f
TB_RTL_LIST_top ?= rtl/sbt_top.f
TB_RTL_ARGS_enc ?= rtl/lib/sim/fakeregfile_64x64.v -f $(TB_RTL_LIST_enc)
TB_RTL_ARGS_top ?= -f $(TB_RTL_LIST_top)
tb_rtl_deps = $(1) $(shell sed -n 's/^\([^+-].*\.s\?vh\?\)$$/\1/p' $(1) 2>/dev/null) \
  $(wildcard rtl/include/*.vh)
TB_RTL_DEPS_enc ?= $(call tb_rtl_deps,$(TB_RTL_LIST_enc))
TB_RTL_DEPS_top ?= $(call tb_rtl_deps,$(TB_RTL_LIST_top))
TB_CI_LIST := dv/tb/ci_tests.txt
MODEL := model/sbt_model.py

# TEST TABLE
# Tests named enc_* run on tb_enc. Per test: base configurations (_CFG, one
# a hart, the last repeated, sv48 when absent), settings on top of them
# (_SET, key=value or hart.key=value, and max_records for the core models)
# and programs (_PROGS, one a hart, the last repeated).
MEASURED := interp_switch interp_table sort_quick sort_merge recur_fib recur_tree sys_write sys_counter

enc_replay_PROGS := interp_switch
enc_replay_SET := max_records=4000
enc_recursion_PROGS := recur_deep
enc_recursion_SET := ras=32 jtc=16
enc_largest_group_SET := va=64 bmap=1 jtc=0 ras=0
enc_stall_limit_SET := stall_en=1 stall_limit=200
enc_overflow_open_map_SET := bmap=32 jtc=8 ovf_space=32
enc_bmap_straddle_SET := bmap=32 sync_per=4096
enc_periodic_target_SET := sync_per=16 bmap=8 jtc=8 ras=8
enc_return_trap_SET := bmap=4 jtc=4 ras=8 sync_per=4096
enc_overflow_recovery_SET := bmap=16 jtc=8 ras=8 sync_per=256 ovf_space=32
enc_stall_two_traps_SET := bmap=8 stall_en=1 stall_limit=600
enc_barrier_full_SET := va=64 bmap=32 jtc=0 ras=0
enc_multi_pass_SET := va=57 bmap=4 jtc=4 ras=4 sync_per=16 priv=8
enc_filter_syscall_PROGS := sys_counter
enc_filter_syscall_SET := priv=1 sync_per=16 bmap=2 ovf_space=8 max_records=6000
# At BMAP 1 every branch of branch_dense is a packet, about 156,000 in all, so
# the packet count passes 65536 twice. Stall mode keeps overflow syncs out.
enc_sync_per_max_PROGS := branch_dense
enc_sync_per_max_SET := va=48 bmap=1 jtc=0 ras=0 sync_per=65536 stall_en=1 stall_limit=65535 \
  max_cycles=600000
# A session cut by a fabric reset while the cfg_* ports already read reset
# values, then a new session. In the _empty variant the first session's
# include range is written backwards, so it traces nothing.
enc_cfg_hold_PROGS := interp_switch
enc_cfg_hold_CFG := enc_cfg_hold
enc_cfg_hold_SET := cmp_addr:0=&main cmp_addr:1=&main+0x176 cmp_addr:2=@2500 max_records=6000
enc_cfg_hold_empty_PROGS := recur_fib
enc_cfg_hold_empty_CFG := enc_cfg_hold_empty
enc_cfg_hold_empty_SET := cmp_addr:0=&fib cmp_addr:1=&fib/end cmp_addr:2=&fib max_records=6000

all_programs_PROGS := $(MEASURED)
all_programs_SET := 0.va=39 1.va=57 2.va=64 3.bmap=1 4.bmap=7 5.jtc=4 5.ras=5 6.jtc=8 6.ras=0 \
  7.bmap=16 sync_per=1024
sv39_upper_PROGS := sv39_upper
sv39_upper_SET := va=39 4.va=48 5.va=57 6.va=64 7.jtc=0
bmap_straddle_SET := bmap=32 sync_per=4096
largest_group_SET := va=64 bmap=1 jtc=0 ras=0 0.jtc=16 1.va=57 2.va=48 3.va=39
enable_midloop_PROGS := $(MEASURED)
flush_open_map_PROGS := $(MEASURED)
flush_open_map_SET := bmap=32
wrap_decode_PROGS := $(filter-out sys_counter,$(MEASURED)) interp_table
wrap_decode_SET := va=64 bmap=1 jtc=0 ras=0 sync_per=16
stop_on_full_PROGS := $(MEASURED)
stop_on_full_SET := bmap=2 jtc=0 ras=0
reset_core_PROGS := $(MEASURED)
reset_core_SET := max_records=8000
reset_fabric_PROGS := $(MEASURED)
reset_fabric_trace_PROGS := $(MEASURED)
# Clock ratio ends of the reset handshake, 0.4 and 2.5 fabric to core
reset_core_ratio_low_PROGS := $(MEASURED)
reset_core_ratio_low_SET := $(reset_core_SET) core_half_ps=1000 fabric_half_ps=2500
reset_core_ratio_high_PROGS := $(MEASURED)
reset_core_ratio_high_SET := $(reset_core_SET) core_half_ps=1250 fabric_half_ps=500
reset_fabric_ratio_low_PROGS := $(MEASURED)
reset_fabric_ratio_low_SET := core_half_ps=1000 fabric_half_ps=2500
reset_fabric_ratio_high_PROGS := $(MEASURED)
reset_fabric_ratio_high_SET := core_half_ps=1250 fabric_half_ps=500
# Core reset alone in a running session with the cores held, the first APB
# access after it, and an enable right after it, at the nominal clocks and
# at both ends of the ratio range
reset_core_first_access_PROGS := $(MEASURED)
reset_core_first_access_SET := max_records=6000
reset_core_first_access_ratio_low_PROGS := $(MEASURED)
reset_core_first_access_ratio_low_SET := $(reset_core_first_access_SET) core_half_ps=1000 \
  fabric_half_ps=2500
reset_core_first_access_ratio_high_PROGS := $(MEASURED)
reset_core_first_access_ratio_high_SET := $(reset_core_first_access_SET) core_half_ps=1250 \
  fabric_half_ps=500
reset_core_enable_PROGS := $(MEASURED)
reset_core_enable_SET := max_records=6000
reset_core_enable_ratio_low_PROGS := $(MEASURED)
reset_core_enable_ratio_low_SET := $(reset_core_enable_SET) core_half_ps=1000 fabric_half_ps=2500
reset_core_enable_ratio_high_PROGS := $(MEASURED)
reset_core_enable_ratio_high_SET := $(reset_core_enable_SET) core_half_ps=1250 fabric_half_ps=500
cfg_while_enabled_PROGS := $(MEASURED)
# CTRL writes while enabled, while enabled with no hart, while flushing and
# while disabled with a sink size of 0
ctrl_writes_PROGS := $(MEASURED)
ctrl_writes_SET := max_records=6000
sink_backpressure_PROGS := $(MEASURED)
sink_backpressure_SET := bmap=4
overflow_in_sync_PROGS := $(MEASURED)
overflow_in_sync_SET := va=64 sync_per=16 ovf_space=16 max_records=100000
overflow_open_map_PROGS := $(MEASURED)
overflow_open_map_SET := bmap=32 jtc=4 max_records=100000
disable_during_drop_PROGS := $(MEASURED)
disable_during_drop_SET := bmap=16 max_records=100000
stall_limit_PROGS := $(MEASURED)
stall_limit_SET := stall_en=1 stall_limit=64 0.stall_en=0 max_records=100000
# OVF_SPACE 128, which the encoder counts as 127, with harts 0 and 1 under a
# slow fabric clock. Groups of eight instructions at BMAP 1 and SYNC_PER 16
# fill the FIFO quickly, so that each drop waits for the FIFO to drain down
# to a half frame.
ovf_space_half_frame_PROGS := branch_dense interp_table
ovf_space_half_frame_SET := va=64 bmap=1 jtc=0 ras=0 sync_per=16 group_instructions=8 \
  ovf_space=128 max_records=60000
trap_storm_entry_PROGS := sys_write sys_counter
trap_storm_entry_SET := bmap=4 jtc=0 ras=0 sync_per=64
flush_sequence_PROGS := $(MEASURED)
flush_core_stopped_PROGS := $(MEASURED)
flush_core_stopped_reset_PROGS := $(MEASURED)
# Four stops of clk_core in traffic. SYNC_PER 64 adds periodic SYNCs, so
# harts without traps also stamp some groups near a stop.
core_clock_stop_PROGS := $(MEASURED)
core_clock_stop_SET := sync_per=64 max_records=6000
window_read_write_PROGS := $(MEASURED)
window_read_write_SET := max_records=16000
axi_sink_PROGS := $(MEASURED)
axi_sink_SET := $(all_programs_SET)
axi_stop_on_full_PROGS := $(MEASURED)
axi_stop_on_full_SET := $(stop_on_full_SET)
axi_wrap_decode_PROGS := $(wrap_decode_PROGS)
axi_wrap_decode_SET := $(wrap_decode_SET) max_records=1000000
axi_error_disable_PROGS := $(MEASURED)
axi_error_disable_SET := max_records=100000
axi_wrap_error_PROGS := $(wrap_decode_PROGS)
axi_wrap_error_SET := $(wrap_decode_SET) max_records=1000000
axi_wrap_reset_core_PROGS := $(wrap_decode_PROGS)
axi_wrap_reset_core_SET := $(wrap_decode_SET) max_records=1000000
bandwidth_axi_SET := bmap=1 jtc=0 ras=0
# Debugger bring-up: every hart at VA 48, BMAP 32, JTC 16
# and RAS 32, SYNC_PER 4096, whole programs into a 16 MB window
debugger_bringup_PROGS := $(MEASURED)
debugger_bringup_SET := va=48 bmap=32 jtc=16 ras=32 sync_per=4096 max_records=1000000

# Comparator tests. A cmp_addr value of @N names the first block of at least
# 8 bytes at or after record N of the hart's own retire trace, /k the k-th
# block after it, and +K or -K a byte offset (dv/tb/common/tb_config.py).
cmp_address_actions_PROGS := $(MEASURED)
cmp_address_actions_CFG := cmp_actions
cmp_address_actions_SET := cmp_addr:0=@3000 cmp_addr:1=@2500+2 cmp_addr:2=@2000+4 max_records=4000
cmp_context_actions_PROGS := $(MEASURED)
cmp_context_actions_CFG := cmp_context
cmp_context_actions_SET := context_phase=300 cmp_addr:2=@2000-0x10 cmp_addr:3=@2000+0x10 \
  max_records=4000
cmp_trigger_status_PROGS := $(MEASURED)
cmp_trigger_status_CFG := cmp_trigger_status
cmp_trigger_status_SET := context_phase=300 cmp_addr:0=@3000 cmp_addr:1=@1000+2 max_records=4000
cmp_ranges_PROGS := $(MEASURED)
cmp_ranges_CFG := cmp_ranges
cmp_ranges_SET := cmp_addr:0=@2000-0x100 cmp_addr:1=@2000+4 cmp_addr:2=@1000 cmp_addr:3=@1000+4 \
  max_records=4000
cmp_adjacent_PROGS := $(MEASURED)
cmp_adjacent_CFG := cmp_adjacent
cmp_adjacent_SET := cmp_addr:0=@3820 cmp_addr:1=@3820+2 cmp_addr:2=@2600 cmp_addr:3=@2600/1 \
  4.cmp_addr:0=@0 4.cmp_addr:1=@0+2 max_records=4000
cmp_drop_PROGS := $(MEASURED)
cmp_drop_CFG := cmp_drop
cmp_drop_SET := cmp_addr:0=@2000+2 max_records=12000
cmp_sv39_upper_PROGS := sv39_upper
cmp_sv39_upper_CFG := cmp_upper cmp_upper cmp_upper cmp_upper cmp_sv39_start
cmp_sv39_upper_SET := 7.va=64 7.cmp_addr:0=0xffffffffc0000014 7.cmp_addr:2=0xffffffffc0000026 \
  max_records=4000
cmp_while_enabled_PROGS := $(MEASURED)
cmp_while_enabled_CFG := cmp_stop_trigger
cmp_while_enabled_SET := cmp_addr:1=@3000+2 cmp_addr:2=@2500+4 max_records=4000
cmp_random_PROGS := $(MEASURED)
cmp_random_SET := cmp_random=1 context_phase=250 max_records=4000

# Configuration sweep. tb_config.py draws every hart's program and settings
# from the seed and prints the draw.
cfg_random_PROGS := $(MEASURED) sv39_upper recur_deep
cfg_random_SET := cfg_random=1 max_records=3000

# Data trace. Each test gives every hart a data mode and table size, mixed
# across harts, and dt_all_programs holds both ends of each range.
DATA_MIX := 0.data_mode=3 0.data_table=0 1.data_mode=3 1.data_table=16 2.data_mode=1 \
  2.data_table=4 3.data_mode=2 3.data_table=8 4.data_mode=3 4.data_table=8 5.data_mode=1 \
  5.data_table=16 6.data_mode=2 6.data_table=0 7.data_mode=0 7.data_table=4
dt_all_programs_PROGS := $(MEASURED)
dt_all_programs_SET := $(all_programs_SET) $(DATA_MIX)
dt_loads_only_PROGS := $(MEASURED)
dt_loads_only_SET := data_mode=1 data_table=8 0.data_table=0 7.data_table=16
dt_stores_only_PROGS := $(MEASURED)
dt_stores_only_SET := data_mode=2 data_table=4 0.data_table=0 7.data_table=16
dt_sv39_upper_PROGS := sv39_upper
dt_sv39_upper_SET := $(sv39_upper_SET) data_mode=3 data_table=16 1.data_table=0 2.data_mode=1 \
  3.data_table=4
# Four iterations of a two-instruction pointer chase fill one group. The
# buffer wraps, and SYNC_PER 256 keeps an entry point of every hart in it.
dt_four_per_group_PROGS := data_walk
dt_four_per_group_SET := group_instructions=8 sync_per=256 $(DATA_MIX) 7.data_mode=1 max_records=13000
dt_trap_sides_PROGS := sys_write
dt_trap_sides_SET := bmap=8 jtc=4 ras=8 data_mode=3 $(filter %.data_table=%,$(DATA_MIX))
dt_stride_sync_PROGS := data_walk
dt_stride_sync_SET := sync_per=16 bmap=16 jtc=8 ras=8 data_mode=3 data_table=16 2.data_table=4 \
  4.data_table=0 6.data_table=8 max_records=13000
dt_overflow_PROGS := $(MEASURED)
dt_overflow_SET := bmap=32 jtc=4 $(DATA_MIX) 7.data_mode=1 max_records=30000
dt_overflow_recovery_PROGS := $(dt_overflow_PROGS)
dt_overflow_recovery_SET := $(dt_overflow_SET)
# Hart 7 takes a data mode as well, so that every hart a drop picks traces
# items.
dt_disable_during_drop_PROGS := $(disable_during_drop_PROGS)
dt_disable_during_drop_SET := $(disable_during_drop_SET) $(DATA_MIX) 7.data_mode=3
dt_stall_trap_SET := stall_en=1 stall_limit=200 bmap=8 $(DATA_MIX) 7.data_mode=1
# STALL_LIMIT at its largest value, so the stall never gives up
dt_stall_trap_strict_SET := $(dt_stall_trap_SET) stall_limit=65535
# An include range around a function called twice, table 0 on even harts and
# 16 on odd ones
dt_cmp_range_PROGS := data_walk
dt_cmp_range_CFG := data_range
dt_cmp_range_SET := cmp_addr:0=&walk_sum cmp_addr:1=&walk_sum/end data_table=0 1.data_table=16 \
  3.data_table=16 5.data_table=16 7.data_table=16 max_records=12000
# The same range, with every hart held to a traced load in each of two
# openings. The second call leaves walk_sum at record 11,403, inside the
# cut of 12,000.
dt_cmp_range_twice_PROGS := data_walk
dt_cmp_range_twice_CFG := data_range
dt_cmp_range_twice_SET := $(dt_cmp_range_SET)
dt_flush_loop_PROGS := data_walk
dt_flush_loop_SET := bmap=32 data_mode=1 data_table=0 1.data_table=16 2.data_mode=3 3.data_table=4
# BMAP 32 and SYNC_PER 4096, so the pointer chase sends mostly data packets
dt_wrap_chase_PROGS := data_walk
dt_wrap_chase_SET := va=48 bmap=32 jtc=16 ras=32 sync_per=4096 data_mode=1 data_table=0 \
  7.data_table=16
# The chase of dt_wrap_chase on harts 0 and 7 alone, whole programs into a
# 1 MB system-memory window that does not wrap
dt_periodic_chase_PROGS := data_walk
dt_periodic_chase_SET := va=48 bmap=32 jtc=16 ras=32 sync_per=4096 0.data_mode=1 0.data_table=0 \
  7.data_mode=1 7.data_table=16 max_records=1000000
# With data trace on, 4,000 records a hart keep the buffer from wrapping, so
# the SYNCs after the reset can be found.
dt_reset_core_PROGS := $(MEASURED)
dt_reset_core_SET := max_records=4000 $(DATA_MIX) 7.data_mode=3
dt_reset_fabric_PROGS := $(MEASURED)
dt_reset_fabric_SET := $(DATA_MIX) 7.data_mode=2
# sv39_upper makes its first loads after about 3,000 records. data_walk is
# left out, because it only clears its arrays in its first 7,000 records, and
# that many records wrap the buffer past the entry points of long periods.
dt_cfg_random_PROGS := $(cfg_random_PROGS)
dt_cfg_random_SET := cfg_random=1 data_random=1 max_records=3200
# Harts 0 and 1 alone, each in a block that jumps to itself. Neither BMAP 1
# nor BMAP 32 sends a MAP there, because the block has no branch, and
# SYNC_PER 65536 lies above the loads of the whole run.
dt_data_only_flush_SET := sync_per=65536 0.bmap=1 0.jtc=0 0.ras=0 0.data_mode=1 0.data_table=0 \
  1.data_mode=3 1.data_table=16

# Comparators and filters in the first groups after an enable, at VA 39 on
# harts 0 to 3 and VA 48 on harts 4 to 7. Addresses are written with other
# bits above VA, except the include range of harts 2 and 6.
FIRST_LOOP := 0x5a5a5a0080000004
FIRST_LOOP_48 := 0xa5a5000080000004
FIRST_LOW := 0xa000000081000004
FIRST_HIGH := 0xc000000081000aa2
cmp_first_groups_CFG := sv39 sv39 sv39 sv39 sv48
cmp_first_groups_SET := bmap=32 jtc=0 ras=0 stall_en=1 stall_limit=65535 \
  0.cmp_addr:0=$(FIRST_LOOP) 0.cmp_action:0=trigger 1.cmp_addr:0=$(FIRST_LOOP) 1.cmp_action:0=stop \
  2.cmp_addr:0=0x81000004 2.cmp_addr:1=0x81000aa2 2.range_mode:0=include \
  3.cmp_addr:0=$(FIRST_LOW) 3.cmp_addr:1=$(FIRST_HIGH) 3.range_mode:0=include \
  4.cmp_addr:0=$(FIRST_LOOP_48) 4.cmp_action:0=trigger 5.cmp_addr:0=$(FIRST_LOOP_48) \
  5.cmp_action:0=stop 6.cmp_addr:0=0x81000004 6.cmp_addr:1=0x81000aa2 6.range_mode:0=include \
  7.cmp_addr:0=$(FIRST_LOW) 7.cmp_addr:1=$(FIRST_HIGH) 7.range_mode:0=include
# Hart 0 alone, with an empty include range in the session before a fabric
# reset and none after it
reset_fabric_restart_PROGS := interp_switch
reset_fabric_restart_SET := va=48 bmap=32 jtc=0 ras=0 0.cmp_addr:0=@200+0x100 0.cmp_addr:1=@200 \
  0.range_mode:0=include max_records=4000
# FUNNEL_WEIGHT 0x3f with every FIFO held full. At a 250 MHz fabric clock the
# share of hart 0 (5.3 bytes a core cycle of the two-hart case) stays below
# what its packer writes, so the weights decide.
funnel_weights_SET := va=48 bmap=1 jtc=0 ras=0 stall_en=1 stall_limit=65535 fabric_half_ps=2000
funnel_weights_two_SET := $(funnel_weights_SET)
# FIFO crossing at both ends of the clock ratio range. Harts 0 and 1 replay
# in full groups at BMAP 1, and SYNC_PER 64 adds an aligned SYNC, with its
# pad and entry flag, every few hundred bytes. Data trace with no table
# sends every load and store as a DADDR, about 1.5 bytes an instruction,
# which is more than the packer writes, so stall mode keeps every group.
FIFO_RATIO_SET := va=64 bmap=1 jtc=0 ras=0 sync_per=64 stall_en=1 group_instructions=8 \
  max_records=40000
fifo_ratio_fast_PROGS := branch_dense recur_tree
fifo_ratio_fast_SET := $(FIFO_RATIO_SET) 1.data_mode=3 core_half_ps=1250 fabric_half_ps=500
fifo_ratio_slow_PROGS := recur_tree interp_table
fifo_ratio_slow_SET := $(FIFO_RATIO_SET) 0.data_mode=3 1.data_mode=3 core_half_ps=1000 \
  fabric_half_ps=2500
# Harts 0 to 6 with data trace keep their FIFOs full behind a slow AXI sink,
# and hart 7 is enabled again with most of its first session still queued.
reenable_backlog_PROGS := $(MEASURED)
reenable_backlog_SET := va=64 sync_per=64 stall_en=1 stall_limit=65535 group_instructions=8 \
  data_mode=3 7.va=48 7.data_mode=0 max_records=6000
# Hart 7 in drop mode with data trace and no table, behind seven replaying
# harts that stall on full FIFOs, and OVF_SPACE 16 so that its overflow
# markers come twice as often
reenable_full_queues_PROGS := $(MEASURED)
reenable_full_queues_SET := va=48 bmap=16 jtc=8 ras=8 data_mode=3 data_table=16 stall_en=1 \
  stall_limit=65535 group_instructions=8 ovf_space=16 7.stall_en=0 7.data_table=0 max_records=100000
# Hart 0 in trap groups at weight 15 and hart 7 at weight 0, both in stall
# mode with data trace, hart 7 with no table so that every item is a DADDR
reenable_stall_backlog_SET := va=48 bmap=16 jtc=8 ras=8 sync_per=64 stall_en=1 stall_limit=65535 \
  0.data_mode=3 0.data_table=16 7.data_mode=3 7.data_table=0

TB_BENCH = $(if $(filter enc_%,$(TEST)),enc,top)
TB_HARTS = $(if $(filter enc,$(TB_BENCH)),1,8)
TB_CFG = $(or $($(TEST)_CFG),sv48)
TB_PROGS = $(filter-out max_records=%,$($(TEST)_PROGS))
TB_SET = $(filter-out max_records=%,$($(TEST)_SET))
TB_MAX_RECORDS = $(or $(patsubst max_records=%,%,$(filter max_records=%,$($(TEST)_SET))),0)
TB_RETIRE = $(addprefix $(TB_DIR)/retire/,$(addsuffix .rt,$(sort $(TB_PROGS))))

# VERILATOR BUILDS
TB_COMMON := dv/tb/common/sbt_tb_retire_if.sv dv/tb/common/sbt_tb_apb_if.sv dv/tb/common/sbt_tb_pkg.sv \
  dv/tb/common/sbt_tb_ingress_monitor.sv dv/tb/common/sbt_tb_ingress_bind.sv \
  dv/tb/common/sbt_tb_watchdog.sv dv/tb/common/sbt_tb_timebase_check.sv
# The checkers of dv/sva are bound in every build, so assertions are on.
TB_SVA_enc := dv/sva/sbt_frontend_sva.sv dv/sva/sbt_queue_sva.sv dv/sva/sbt_backend_sva.sv \
  dv/sva/sbt_data_sva.sv dv/sva/sbt_former_interval_sva.sv
TB_SVA_top := $(TB_SVA_enc) dv/sva/sbt_fabric_sva.sv dv/sva/sbt_axi_sva.sv dv/sva/sbt_range_cover_sva.sv
TB_SOURCES_enc := $(TB_COMMON) $(TB_SVA_enc) dv/tb/enc/sbt_tb_enc_fifo.sv dv/tb/enc/tb_enc.sv
TB_SOURCES_top := $(TB_COMMON) $(TB_SVA_top) dv/tb/common/sbt_tb_timebase.sv dv/tb/common/sbt_tb_axi_slave.sv \
  dv/tb/common/sbt_tb_buffer_monitor.sv dv/tb/top/tb_top.sv
TB_FLAGS = --cc --exe --main --timing --assert --timescale 1ps/1ps --no-sched-zero-delay --x-assign unique \
  --x-initial unique -Irtl/include --verilate-jobs $(TB_BUILD_JOBS) $(TB_SPLIT_FLAGS) $(TB_COVERAGE_FLAGS)

# C++ BUILD
# Under a job server the compiles take its slots, and alone TB_BUILD_JOBS.
tb_jobs = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(TB_BUILD_JOBS))

# Every .cpp file is compiled on its own, so that make spreads the model over
# TB_BUILD_JOBS cores. Verilator inlines the test tasks into one coroutine of
# the bench module, which no split option divides, and gcc spends most of the
# build on that function at -Os. The file that holds it, the largest one that
# defines an initial coroutine of the bench module, is therefore compiled at
# TB_BENCH_OPT. The other files of the bench module keep the default -Os,
# because Verilator also inlines per-cycle code into the bench module (the
# fabric side, the bound checkers and the bench's clocked blocks), and that
# code at -O0 slowed every top-level run by about a third. The precompiled
# header is refused at another level, so the file reads the header itself.
TB_SPLIT_FLAGS := --output-split 20000 --output-split-cfuncs 5000 --output-groups 0
TB_BENCH_OPT ?= -O0
tb_bench_opt = $$(grep -l -E '^VlCoroutine Vtb_$(1)_tb_$(1)___eval_initial__.*\{$$' \
  $(@D)/Vtb_$(1)_tb_$(1)__*.cpp | xargs ls -S | head -1 | \
  sed 's|.*/\(.*\)\.cpp$$|--eval=\1.o:OPT_FAST:=$(TB_BENCH_OPT) --eval=\1.o:VK_PCH_I_FAST:=|')

# COVERAGE BUILDS
# With COVERAGE=1 the benches are built apart in obj_enc_cov and obj_top_cov,
# and every run writes its counts into COVERAGE_DATA. The counters keep
# Verilator from splitting sbt_syn_ctx_new_s4 into bits, so it reports a
# circular path there that the plain build does not see. Yosys checks the
# real netlist for loops in make elab.
COVERAGE ?= 0
COVERAGE_FLAGS ?= --coverage-line --coverage-user -Wno-UNOPTFLAT
COVERAGE_DATA ?= $(abspath $(BUILD_DIR)/coverage/data)
TB_COVERAGE_FLAGS = $(if $(filter 1,$(COVERAGE)),$(COVERAGE_FLAGS))
TB_OBJ_SUFFIX := $(if $(filter 1,$(COVERAGE)),_cov,)

.SECONDEXPANSION:
# Files the bench sources include
TB_INCLUDES := $(wildcard dv/tb/common/*.svh)

$(TB_DIR)/obj_%$(TB_OBJ_SUFFIX)/Vtb: $$(TB_SOURCES_$$*) $$(TB_RTL_DEPS_$$*) $(TB_INCLUDES)
	@mkdir -p $(@D)
	@echo "building tb_$* in $(@D)"
	@$(VERILATOR) $(TB_FLAGS) --top-module tb_$* -Mdir $(@D) -o Vtb $(TB_SOURCES_$*) $(TB_RTL_ARGS_$*) \
	  > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; echo "FAIL: tb_$* build"; exit 1; }
	@$(MAKE) --no-print-directory -C $(@D) -f Vtb_$*.mk $(tb_jobs) $(call tb_bench_opt,$*) Vtb \
	  >> $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; echo "FAIL: tb_$* build"; exit 1; }
	@touch $@

# RETIRE TRACES
$(TB_DIR)/retire/%.rt: $(TB_PROG_DIR)/%.commits $(TB_PROG_DIR)/%.elf $(MODEL)
	@mkdir -p $(@D)
	$(PYTHON) $(MODEL) retire --elf $(TB_PROG_DIR)/$*.elf --commits $< > $@.tmp
	mv $@.tmp $@

# ONE TEST
TB_RUN = $(TB_DIR)/$(TEST)_$(SEED)
TB_SIM = $(TB_DIR)/obj_$(TB_BENCH)$(TB_OBJ_SUFFIX)/Vtb
TB_COVERAGE_ARG = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COVERAGE_DATA)/$(TEST)_$(SEED).dat,)

.PHONY: tb-run tb-ci tb-ci-build tb-check-args

tb-check-args:
	@test -n "$(TEST)" || { echo "FAIL: tb-run needs TEST=name SEED=n"; exit 1; }
	@grep -q -E "^$(TEST) " $(TB_CI_LIST) || [ -n "$($(TEST)_SET)$($(TEST)_PROGS)" ] \
	  || { echo "FAIL: $(TEST) is not a known test ($(TB_CI_LIST) lists them)"; exit 1; }
	@test -n "$(SEED)" || { echo "FAIL: tb-run needs TEST=name SEED=n"; exit 1; }

# Each setting is quoted for the shell, because a symbol reference such as
# &walk_sum would otherwise put the command in the background.
tb-run: tb-check-args $(TB_SIM) $(TB_RETIRE) $(MODEL)
	@rm -rf $(TB_RUN) $(if $(TB_COVERAGE_ARG),$(COVERAGE_DATA)/$(TEST)_$(SEED).dat)
	@mkdir -p $(TB_RUN) $(if $(TB_COVERAGE_ARG),$(COVERAGE_DATA))
	@$(PYTHON) dv/tb/common/tb_config.py --harts $(TB_HARTS) --cfg-dir $(TB_CFG_DIR) --cfg $(TB_CFG) \
	  --set $(foreach setting,$(TB_SET),'$(setting)') --progs $(TB_PROGS) --prog-dir $(TB_PROG_DIR) --retire-dir $(TB_DIR)/retire \
	  --out-dir $(TB_RUN) --seed $(SEED) --max-records $(TB_MAX_RECORDS) > $(TB_RUN)/plusargs || { echo "FAIL: $(TEST) $(SEED) configuration"; exit 1; }
	@start=$$(date +%s); \
	$(abspath $(TB_SIM)) +test=$(TEST) +seed=$(SEED) +out_dir=$(TB_RUN)/ +max_records=$(TB_MAX_RECORDS) \
	  $$(cat $(TB_RUN)/plusargs) +verilator+rand+reset+2 +verilator+seed+$(SEED) $(TB_COVERAGE_ARG) \
	  > $(TB_RUN)/sim.log 2>&1; \
	status=$$?; \
	grep -E "ERROR|Assertion|%Error|%Warning" $(TB_RUN)/sim.log | head -20; \
	if [ $$status -ne 0 ] || ! grep -q "^PASS: " $(TB_RUN)/sim.log; then \
	  echo "FAIL: $(TEST) $(SEED) simulation ($$(( $$(date +%s) - start )) s, see $(TB_RUN)/sim.log)"; exit 1; \
	fi; \
	echo "PASS: $(TEST) $(SEED) simulation ($$(( $$(date +%s) - start )) s)"; \
	test -s $(TB_RUN)/checks.txt || { echo "FAIL: $(TEST) $(SEED) wrote no model check"; exit 1; }; \
	failed=0; \
	while read -r name command; do \
	  if $(PYTHON) $$command > $(TB_RUN)/$$name.log 2>&1; then \
	    echo "PASS: $(TEST) $(SEED) $$name"; \
	  else \
	    echo "FAIL: $(TEST) $(SEED) $$name (see $(TB_RUN)/$$name.log)"; tail -5 $(TB_RUN)/$$name.log; \
	    failed=1; \
	  fi; \
	done < $(TB_RUN)/checks.txt; \
	exit $$failed

# CI LIST
# Every line of the list is a target of its own, so make runs the tests with
# its job slots and starts the tb_enc tests while tb_top is still building.
# A run always leaves a result file, and the summary judges them afterwards.
# Run alone, tb-ci takes TB_CI_JOBS slots. Under make -j it shares the
# caller's.
TB_CI_JOBS ?= $(shell nproc 2>/dev/null || echo 2)
TB_KNOWN := dv/tb/known_failures.txt
TB_CI_LOGS := $(TB_DIR)/ci_logs
TB_ALL_RETIRE = $(patsubst $(TB_PROG_DIR)/%.commits,$(TB_DIR)/retire/%.rt,$(wildcard $(TB_PROG_DIR)/*.commits))
TB_CI_LISTED = $(shell grep -v -E '^[[:space:]]*(\#|$$)' $(TB_CI_LIST) 2>/dev/null | awk '{print $$1 "_" $$2}')
# The runs that took the most processor time when measured are started
# first, so that none of them is left running alone at the end.
TB_CI_FIRST := cmp_drop_56 cmp_random_61 cmp_random_62 cmp_adjacent_55 cmp_ranges_54 cmp_address_actions_51 \
  cfg_random_87 cfg_random_92 cfg_random_88 bandwidth_axi_33 cmp_trigger_status_53 cfg_random_91 \
  cfg_random_89 disable_during_drop_25 cfg_while_enabled_21 cfg_random_93
TB_CI_RUNS = $(foreach run,$(TB_CI_FIRST),$(filter $(run),$(TB_CI_LISTED))) \
  $(filter-out $(TB_CI_FIRST),$(TB_CI_LISTED))
tb_ci_test = $(patsubst %_$(lastword $(subst _, ,$(1))),%,$(1))
tb_ci_seed = $(lastword $(subst _, ,$(1)))
tb_ci_bench = $(if $(filter enc_%,$(1)),enc,top)

.PHONY: tb-ci-results

tb-ci-build: $(TB_DIR)/obj_enc$(TB_OBJ_SUFFIX)/Vtb $(TB_DIR)/obj_top$(TB_OBJ_SUFFIX)/Vtb $$(TB_ALL_RETIRE)

# The benches are prerequisites, so they build while the programs and their
# commit logs are still being made.
tb-ci: $(TB_DIR)/obj_top$(TB_OBJ_SUFFIX)/Vtb $(TB_DIR)/obj_enc$(TB_OBJ_SUFFIX)/Vtb
	@test -s $(TB_CI_LIST) || { echo "FAIL: $(TB_CI_LIST) is missing or empty"; exit 1; }
	@rm -rf $(TB_CI_LOGS) $(if $(filter 1,$(COVERAGE)),$(COVERAGE_DATA))
	@mkdir -p $(TB_CI_LOGS)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  -k $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(TB_CI_JOBS)) tb-ci-results || true
	@passed=0; failed=0; known=0; \
	while read -r test seed; do \
	  case "$$test" in ''|'#'*) continue;; esac; \
	  result=$$(cut -d' ' -f3 $(TB_CI_LOGS)/$${test}_$${seed}.result 2>/dev/null || echo fail); \
	  case "$$result" in \
	    pass) passed=$$((passed + 1));; \
	    *) if grep -q -E "^$$test $$seed " $(TB_KNOWN) 2>/dev/null; then \
	         echo "KNOWN FAILURE: $$test $$seed (listed in $(TB_KNOWN))"; known=$$((known + 1)); \
	       else \
	         echo "FAIL: $$test $$seed, see $(TB_CI_LOGS)/$${test}_$${seed}.log"; \
	         grep -E "^FAIL" $(TB_CI_LOGS)/$${test}_$${seed}.log | head -5; failed=$$((failed + 1)); \
	       fi;; \
	  esac; \
	done < $(TB_CI_LIST); \
	echo "tb-ci: $$passed passed, $$failed failed, $$known known failures"; \
	test $$failed -eq 0 -a $$passed -gt 0

# tb_top takes longest to build, so it is started first.
tb-ci-results: $(TB_DIR)/obj_top$(TB_OBJ_SUFFIX)/Vtb $(TB_DIR)/obj_enc$(TB_OBJ_SUFFIX)/Vtb \
  $(addprefix $(TB_CI_LOGS)/,$(addsuffix .result,$(TB_CI_RUNS)))

# The retire traces are all made first, because two runs that share a
# program would otherwise write its trace at the same time. A result line
# gives the run's wall time and the processor time of the simulation and
# the model checks together.
$(TB_CI_LOGS)/%.result: $$(TB_DIR)/obj_$$(call tb_ci_bench,$$*)$$(TB_OBJ_SUFFIX)/Vtb $$(TB_ALL_RETIRE)
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) tb-run \
	  TEST=$(call tb_ci_test,$*) SEED=$(call tb_ci_seed,$*) < /dev/null > $(TB_CI_LOGS)/$*.log 2>&1; \
	then result=pass; else result=fail; fi; \
	times > $@.cpu; \
	cpu=$$(awk 'END { split($$1, user, /[ms]/); split($$2, kernel, /[ms]/); \
	  printf "%d", user[1] * 60 + user[2] + kernel[1] * 60 + kernel[2] }' $@.cpu); \
	echo "$(call tb_ci_test,$*) $(call tb_ci_seed,$*) $$result $$(( $$(date +%s) - start )) s $$cpu s cpu" > $@; \
	cat $@

# Every encoder-level test of the CI list, one after the other.
.PHONY: tb-enc
tb-enc:
	@grep -E '^enc_' $(TB_CI_LIST) | while read -r test seed; do \
	  $(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) tb-run TEST=$$test SEED=$$seed \
	    < /dev/null || exit 1; \
	done
