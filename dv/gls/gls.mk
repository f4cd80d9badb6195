BUILD_DIR ?= build
TB_DIR ?= $(BUILD_DIR)/tb
PYTHON ?= python3
IVERILOG ?= iverilog
VVP ?= vvp

# NETLISTS AND CELLS
# Each run takes the routed netlist of a unit when this build folder has
# one, and otherwise that of make synth-encoder_flat, make
# synth-enc_front, make synth-enc_data, make synth-enc_back or make
# synth-fabric. The platform's cell models run in Icarus with only the
# flop delay below added, since Icarus drives the delayed nets of their
# timing checks as copies of the pins. dff.v and empty.v of the same
# folder are stand-ins for other tools and are left out, so the
# physical-only cells of a routed netlist get empty modules written at
# build time, and any other cell without a model fails the build.
GLS_DIR := $(BUILD_DIR)/gls
GLS_SYN_RESULTS := $(BUILD_DIR)/syn/results/asap7/sbt
GLS_ENCODER_NETLIST ?= $(GLS_SYN_RESULTS)/encoder_flat/1_2_yosys.v
# Netlists are never committed, so a routed netlist comes from a layout
# run in this build folder. The fabric netlist is the routed one of make
# pnr-fabric when the build folder has it, and the synthesized one
# otherwise.
GLS_ROUTED_FABRIC := $(GLS_SYN_RESULTS)/fabric/6_final.v
GLS_FABRIC_NETLIST ?= $(if $(wildcard $(GLS_ROUTED_FABRIC)),$(GLS_ROUTED_FABRIC),$(GLS_SYN_RESULTS)/fabric/1_2_yosys.v)
GLS_PLATFORM = $(FLOW_HOME)/platforms/asap7
GLS_CELL_MODELS = $(filter-out %/dff.v %/empty.v,$(wildcard $(GLS_PLATFORM)/verilog/stdcell/*.v))
GLS_SEQ_LIBERTY = $(wildcard $(GLS_PLATFORM)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)

# CLOCK-TO-OUTPUT DELAY
# Without SDF every cell has zero delay, so in a routed netlist a flop on
# fewer clock tree levels would change before a flop or macro on more
# levels samples it. The build compiles a copy of the sequential models in
# which flop and latch outputs change GLS_FLOP_DELAY_PS after the edge,
# after the tree has settled and far inside the shortest period. Clock
# gates keep zero delay, so the tree stays balanced. The macro models
# write their outputs by nonblocking assignment and need no delay.
GLS_FLOP_DELAY_PS ?= 10
GLS_SEQ_MODEL = $(foreach model,$(GLS_CELL_MODELS),$(if $(findstring _SEQ_,$(notdir $(model))),$(model)))
GLS_COMB_MODELS = $(filter-out $(GLS_SEQ_MODEL),$(GLS_CELL_MODELS))
GLS_FLOP_MODELS = $(PYTHON) dv/gls/gls_flop_delay.py --model $(GLS_SEQ_MODEL) \
  --delay-ps $(GLS_FLOP_DELAY_PS) -o $(1)/seq_cells.v || exit 1
GLS_MACRO_MODELS := rtl/lib/sim/fakeregfile_64x64.v rtl/lib/sim/fakeregfile_128x64.v \
  rtl/lib/sim/fakeram_256x128.v

# ENCODER MODE
# flat runs the flattened encoder netlist. units runs the RTL wrapper
# sbt_encoder around netlists of its three layout units, each the routed
# netlist of make pnr-enc_front, make pnr-enc_data or make pnr-enc_back
# when the build folder has it and otherwise the synthesized one. A unit
# without either netlist fails the build, since no unit runs from its RTL.
# The default is units once all three routed netlists are there. The
# fabric runs take the same three unit netlists for each hart in either
# mode.
GLS_BLOCK_RESULTS := $(BUILD_DIR)/syn/results/asap7
GLS_ROUTED_FRONT := $(GLS_BLOCK_RESULTS)/sbt_sbt_frontend/top2/6_final.v
GLS_ROUTED_DATA := $(GLS_BLOCK_RESULTS)/sbt_sbt_enc_data/top2/6_final.v
GLS_ROUTED_BACK := $(GLS_BLOCK_RESULTS)/sbt_sbt_enc_back/top2/6_final.v
GLS_SYN_FRONT := $(GLS_SYN_RESULTS)/enc_front/1_2_yosys.v
GLS_SYN_DATA := $(GLS_SYN_RESULTS)/enc_data/1_2_yosys.v
GLS_SYN_BACK := $(GLS_SYN_RESULTS)/enc_back/1_2_yosys.v
GLS_ROUTED_ALL := $(and $(wildcard $(GLS_ROUTED_FRONT)),$(wildcard $(GLS_ROUTED_DATA)),\
  $(wildcard $(GLS_ROUTED_BACK)))
GLS_ENCODER_MODE ?= $(if $(GLS_ROUTED_ALL),units,flat)
GLS_FRONT_SOURCE ?= $(if $(wildcard $(GLS_ROUTED_FRONT)),$(GLS_ROUTED_FRONT),$(GLS_SYN_FRONT))
GLS_DATA_SOURCE ?= $(if $(wildcard $(GLS_ROUTED_DATA)),$(GLS_ROUTED_DATA),$(GLS_SYN_DATA))
GLS_BACK_SOURCE ?= $(if $(wildcard $(GLS_ROUTED_BACK)),$(GLS_ROUTED_BACK),$(GLS_SYN_BACK))
GLS_ENCODER_LIST := rtl/sbt_encoder.f
GLS_RTL_OF = $(shell sed -n 's/^\([^+-].*\.v\)$$/\1/p' $(1))
GLS_ENCODER_WRAPPER = $(shell grep -l '^module sbt_encoder\b' $(call GLS_RTL_OF,$(GLS_ENCODER_LIST)))
GLS_INSTANCE_OF = $(if $(GLS_ENCODER_WRAPPER),$(shell awk '$$1 == "$(1)" { print $$2 }' \
  $(GLS_ENCODER_WRAPPER)))
GLS_FRONT_INSTANCE = $(call GLS_INSTANCE_OF,sbt_frontend)
GLS_DATA_INSTANCE = $(call GLS_INSTANCE_OF,sbt_enc_data)
GLS_BACK_INSTANCE = $(call GLS_INSTANCE_OF,sbt_enc_back)

# Every encoder file but those of the three units is compiled, which gives
# the wrapper and the library modules. The files of the units' own
# submodules are compiled too and left unused.
GLS_UNIT_MODULES := sbt_frontend sbt_enc_data sbt_enc_back
GLS_UNIT_FILE_OF = $(shell grep -l '^module $(1)\b' $(call GLS_RTL_OF,$(GLS_ENCODER_LIST)))
GLS_UNIT_RTL = $(foreach module,$(GLS_UNIT_MODULES),$(call GLS_UNIT_FILE_OF,$(module)))
GLS_ENCODER_RTL = $(filter-out $(GLS_UNIT_RTL),$(call GLS_RTL_OF,$(GLS_ENCODER_LIST)))

# NETLIST KINDS
# A unit counts as routed only when its netlist is the routed one of this
# build folder, the stamp beside it names a finished layout of the tree's
# hash, and the unit's sign-off report, written after that stamp, says the
# checks passed. A layout of older RTL keeps its 6_final.v until the unit
# is laid out again, and the stamp reads finished before make pnr-UNIT has
# run the sign-off check. Any other routed netlist is stale. A build
# copies each netlist and records its kind, and every result line names
# the kinds, so only a run on the routed netlists of every unit reads as
# the routed sign-off. The call takes the unit, the netlist, the routed
# netlist of the build folder and the target.
GLS_HASH = $(PYTHON) scripts/pnr_hash.py --work $(abspath $(BUILD_DIR)/syn)
define GLS_NETLIST_KIND
unit=$(1); source=$(2); routed=$(3); \
if [ "$$(realpath -m $$source)" = "$$(realpath -m $$routed)" ]; then \
  tree=$$($(GLS_HASH) $$unit) || { echo "FAIL: $(4) cannot hash the tree's $$unit unit"; exit 1; }; \
  stamp=$$(dirname $$routed)/pnr_hash.txt; \
  report=$(BUILD_DIR)/syn/$${unit}_final.txt; \
  if [ ! -f $$stamp ]; then \
    reason="it has no layout stamp"; \
  elif [ "$$(cat $$stamp)" != "$$tree finished" ]; then \
    reason="its stamp reads '$$(cat $$stamp)', not a finished layout of the tree's hash $$tree"; \
  elif ! grep -q '^sign-off checks passed' $$report 2>/dev/null; then \
    reason="$$report does not say that the sign-off checks passed (make pnr-$$unit)"; \
  elif [ ! $$report -nt $$stamp ]; then \
    reason="$$report is older than the layout stamp (make pnr-check UNIT=$$unit)"; \
  else \
    reason=; \
  fi; \
  if [ -z "$$reason" ]; then \
    kind=routed; \
  else \
    kind=stale; \
    echo "$(4): the routed $$unit netlist $$routed is stale, because $$reason"; \
  fi; \
elif [ -s $$routed ]; then \
  kind=substitute; \
  echo "$(4): $$unit from $$source as given, in place of the routed netlist $$routed"; \
else \
  case $$source in \
  */1_2_yosys.v) kind=synthesized;; \
  *) kind=substitute;; \
  esac; \
  if [ -s $$source ]; then \
    echo "$(4): no routed $$unit netlist $$routed, so the run falls back to the $$kind netlist $$source"; \
  else \
    echo "$(4): no routed $$unit netlist $$routed, and no $$kind netlist $$source either"; \
  fi; \
fi
endef

# The result line's account of the netlists that a build recorded, and
# of the flops that its reset check covers.
GLS_KINDS = $$(awk '{ printf "%s%s %s", (NR > 1 ? ", " : ""), $$1, $$2 }' $(1)/netlists.txt)
GLS_RESET_COUNTS = $$(awk '{ printf "%s%s %s", (NR > 1 ? ", " : ""), $$1, $$2 }' $(1)/reset_counts.txt)

# The data trace setting of a hart in a run's plusargs, and how many memory
# records its drive log holds.
GLS_DATA_OF = $$(sed -n 's/^+cfg_data$(2)=\(.*\)/HART_DCFG 0x\1/p' $(1)/hart$(2).plusargs), \
  $$(grep -c '^M' $(1)/hart$(2).rec) memory records

# REPLAY
# The first encoder run is the fabric runs' sv48 replay with the FIFO always
# read and data trace off. The second is Sv39 with the jump from user space
# into the upper half, BMAP 1, no cache or return stack, and stall mode,
# with the FIFO reader holding until stall rises. The third is sv48 with
# loads and stores traced through a 16-entry table, on the strided walks
# of data_walk, with the FIFO always read.
GLS_PROG ?= interp_switch
GLS_CFG ?= dv/tests/cases/cfg/sv48.json
GLS_GROUPS ?= 3000
GLS_SEED ?= 1
GLS_STALL_PROG ?= sv39_upper
GLS_STALL_CFG ?= dv/tests/cases/cfg/sv39.json
GLS_STALL_SET ?= bmap=1 jtc=0 ras=0 stall_en=1
GLS_STALL_GROUPS ?= 0
GLS_DATA_PROG ?= data_walk
GLS_DATA_SET ?= data_mode=3 data_table=16
GLS_ENCODER_DIR = $(GLS_DIR)/encoder_$(GLS_ENCODER_MODE)
GLS_ENCODER_TB := dv/gls/tb_gls_encoder.sv

GLS_FABRIC_DIR := $(GLS_DIR)/fabric
GLS_FABRIC_TB := dv/gls/tb_gls_fabric.sv
GLS_FABRIC_PROGS ?= interp_switch sort_quick
# The buffer run reads the sink back over APB a word at a time, which
# takes most of its time, so with data trace it replays fewer groups.
GLS_BUFFER_GROUPS ?= 1000
GLS_AXI_GROUPS ?= 2000
GLS_AXI_SET ?= bmap=1 jtc=0 ras=0
# Data trace settings of the fabric runs, where H. names hart H. Between
# them the two runs take each of the three data modes and each table size.
GLS_FABRIC_DATA_SET ?= 0.data_mode=3 0.data_table=16 1.data_mode=1 1.data_table=0
# The AXI run traces stores alone, because at BMAP 1 with loads traced the
# back end falls behind the retire rate and drops groups, which the drive
# logs do not allow for.
GLS_AXI_DATA_SET ?= 0.data_mode=2 0.data_table=4 1.data_mode=2 1.data_table=8
GLS_AXI_ERROR_BACK ?= 8
GLS_TOP_LIST := rtl/sbt_top.f
GLS_TOP_RTL = $(filter-out rtl/fabric/% rtl/sbt_top.v $(GLS_UNIT_RTL),$(call GLS_RTL_OF,$(GLS_TOP_LIST)))
GLS_AXI_SLAVE := dv/tb/common/sbt_tb_axi_slave.sv

.PHONY: gls gls-encoder gls-encoder-build gls-encoder-sv48 gls-encoder-sv39 gls-encoder-data \
  gls-fabric gls-fabric-build gls-fabric-buffer gls-fabric-axi

gls: gls-encoder gls-fabric

gls-encoder: gls-encoder-sv48 gls-encoder-sv39 gls-encoder-data

gls-fabric: gls-fabric-buffer gls-fabric-axi

GLS_CELL_CHECK = test -n "$(GLS_CELL_MODELS)" -a -n "$(GLS_SEQ_LIBERTY)" \
  || { echo "FAIL: no ASAP7 cell models or Liberty file under $(GLS_PLATFORM)"; exit 1; }; \
  test $(words $(GLS_SEQ_MODEL)) -eq 1 \
  || { echo "FAIL: no single sequential cell model file under $(GLS_PLATFORM)"; exit 1; }
GLS_WRAPPER_CHECK = test -n "$(GLS_ENCODER_WRAPPER)" \
  || { echo "FAIL: no sbt_encoder in $(GLS_ENCODER_LIST)"; exit 1; }; \
  test $(words $(GLS_FRONT_INSTANCE)) -eq 1 -a $(words $(GLS_DATA_INSTANCE)) -eq 1 \
    -a $(words $(GLS_BACK_INSTANCE)) -eq 1 \
  || { echo "FAIL: no single instance of each of $(GLS_UNIT_MODULES) in $(GLS_ENCODER_WRAPPER)"; exit 1; }; \
  test $(words $(GLS_UNIT_RTL)) -eq 3 \
  || { echo "FAIL: no single file of each of $(GLS_UNIT_MODULES) in $(GLS_ENCODER_LIST)"; exit 1; }

# ENCODER BUILD
# The reset check covers the flops of all three units in units mode. The
# flattened netlist keeps each unit's instance name at the head of its
# flops' names, which gives the counts of each unit in flat mode.
gls-encoder-build: flow-home
	@$(GLS_CELL_CHECK)
	@rm -rf $(GLS_ENCODER_DIR)
	@mkdir -p $(GLS_ENCODER_DIR)
	@start=$$(date +%s); \
	case "$(GLS_ENCODER_MODE)" in \
	flat) \
	  test -s "$(GLS_ENCODER_NETLIST)" \
	    || { echo "FAIL: no encoder netlist $(GLS_ENCODER_NETLIST) (make synth-encoder_flat)"; exit 1; }; \
	  echo "gls-encoder: flat mode $(if $(GLS_ROUTED_ALL),(set by GLS_ENCODER_MODE),(the build folder lacks the routed netlist of a unit))," \
	    "encoder netlist $(GLS_ENCODER_NETLIST)"; \
	  case $(GLS_ENCODER_NETLIST) in \
	  */1_2_yosys.v) kind=synthesized;; \
	  *) kind=substitute;; \
	  esac; \
	  echo "encoder_flat $$kind $(GLS_ENCODER_NETLIST)" > $(GLS_ENCODER_DIR)/netlists.txt; \
	  netlists="$(GLS_ENCODER_NETLIST)"; scopes=dut; names=encoder_flat; rtl=; \
	  split="--split $(GLS_FRONT_INSTANCE)=enc_front $(GLS_DATA_INSTANCE)=enc_data $(GLS_BACK_INSTANCE)=enc_back";; \
	units) \
	  $(GLS_WRAPPER_CHECK); \
	  netlists=; names=; \
	  for unit in enc_front:$(GLS_FRONT_SOURCE):$(GLS_ROUTED_FRONT) \
	    enc_data:$(GLS_DATA_SOURCE):$(GLS_ROUTED_DATA) \
	    enc_back:$(GLS_BACK_SOURCE):$(GLS_ROUTED_BACK); do \
	    layout=$${unit%%:*}; rest=$${unit#*:}; \
	    $(call GLS_NETLIST_KIND,$$layout,$${rest%%:*},$${rest#*:},gls-encoder); \
	    test -s $$source || { echo "FAIL: no $$layout netlist $$source (make synth-$$layout)"; exit 1; }; \
	    cp $$source $(GLS_ENCODER_DIR)/$$layout.v; \
	    echo "$$layout $$kind $$source" >> $(GLS_ENCODER_DIR)/netlists.txt; \
	    echo "gls-encoder: units mode, $$layout from the $$kind netlist $$source"; \
	    netlists="$$netlists $(GLS_ENCODER_DIR)/$$layout.v"; names="$$names $$layout"; \
	  done; \
	  $(PYTHON) dv/gls/gls_clocks.py \
	    --netlist $(foreach unit,enc_front enc_data enc_back,$(unit)=$(GLS_ENCODER_DIR)/$(unit).v) || exit 1; \
	  scopes="$(addprefix dut.,$(GLS_FRONT_INSTANCE) $(GLS_DATA_INSTANCE) $(GLS_BACK_INSTANCE))"; \
	  rtl="$(GLS_ENCODER_RTL)"; split=;; \
	*) echo "FAIL: GLS_ENCODER_MODE must be flat or units"; exit 1;; \
	esac; \
	$(PYTHON) dv/gls/gls_cells.py --models $(GLS_CELL_MODELS) $(GLS_MACRO_MODELS) --netlist $$netlists \
	  -o $(GLS_ENCODER_DIR)/physical_cells.v || exit 1; \
	$(call GLS_FLOP_MODELS,$(GLS_ENCODER_DIR)); \
	$(PYTHON) dv/gls/gls_flops.py --liberty $(GLS_SEQ_LIBERTY) --netlist $$netlists --scope $$scopes \
	  --name $$names $$split --counts $(GLS_ENCODER_DIR)/reset_counts.txt \
	  -o $(GLS_ENCODER_DIR)/reset_flops.svh || exit 1; \
	$(IVERILOG) -g2012 -Irtl/include -Idv/gls -I$(GLS_ENCODER_DIR) -s tb_gls_encoder -o $(GLS_ENCODER_DIR)/tb.vvp \
	  $(GLS_ENCODER_TB) dv/gls/sbt_gls_replay.sv $(GLS_COMB_MODELS) $(GLS_ENCODER_DIR)/seq_cells.v \
	  $(GLS_MACRO_MODELS) $(GLS_ENCODER_DIR)/physical_cells.v $$rtl $$netlists > $(GLS_ENCODER_DIR)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GLS_ENCODER_DIR)/build.log | tail -20; echo "FAIL: gls-encoder build"; exit 1; }; \
	echo "gls-encoder: build $$(( $$(date +%s) - start )) s"

# ENCODER RUNS
# A run takes its name, program, configuration, overrides, group count and
# plusargs. The compare uses the groups as the bench drove them, which are
# checked against the planned ones. A failing step stops the recipe, so the
# summary line is printed only when the simulation, the compare and the
# changed-byte compare all gave their expected result.
define GLS_ENCODER_RUN
	@run=$(GLS_ENCODER_DIR)/$(1); \
	rm -rf $$run; mkdir -p $$run; \
	start=$$(date +%s); \
	$(PYTHON) dv/gls/gls_stream.py stimulus --retire $(TB_DIR)/retire/$(2).rt --cfg $(3) \
	  $(addprefix --set ,$(4)) --groups $(5) --seed $(GLS_SEED) --out-dir $$run || exit 1; \
	$(VVP) -n $(GLS_ENCODER_DIR)/tb.vvp +out_dir=$$run/ +seed=$(GLS_SEED) $(6) \
	  $$(cat $$run/hart0.plusargs) > $$run/sim.log 2>&1; \
	grep -E 'ERROR|flop unknown|reset flops|groups driven|stall rose|reader holds' $$run/sim.log | head -30; \
	grep -q '^PASS: ' $$run/sim.log || { echo "FAIL: gls-encoder $(1) simulation, see $$run/sim.log"; exit 1; }; \
	simulated=$$(date +%s); \
	$(PYTHON) dv/gls/gls_stream.py decisions --driven $$run/hart0.drv --planned $$run/hart0.rec \
	  -o $$run/driven.dec || exit 1; \
	$(PYTHON) dv/gls/gls_stream.py image --words $$run/words.txt -o $$run/sink.bin || exit 1; \
	$(PYTHON) model/sbt_model.py compare --records $$run/hart0.drv --decisions $$run/driven.dec \
	  --cfg $$run/hart0.json --trace $$run/sink.bin --hart 0 \
	  || { echo "FAIL: gls-encoder $(1) stream differs from the model"; exit 1; }; \
	$(PYTHON) dv/gls/gls_stream.py image --words $$run/words.txt --change-byte \
	  -o $$run/sink_changed.bin > /dev/null || exit 1; \
	echo "model/sbt_model.py compare --records $$run/hart0.drv --decisions $$run/driven.dec \
	  --cfg $$run/hart0.json --trace $$run/sink_changed.bin --hart 0" > $$run/changed.cmd; \
	$(PYTHON) dv/tb/common/expect_mismatch.py $$run/changed.cmd > $$run/changed.log 2>&1 \
	  || { cat $$run/changed.log; echo "FAIL: gls-encoder $(1) compare passed a changed byte"; exit 1; }; \
	echo "PASS: gls-encoder $(1) ($(GLS_ENCODER_MODE): $(call GLS_KINDS,$(GLS_ENCODER_DIR)))," \
	  "$$(grep -c '^G' $$run/hart0.drv) groups of $(2), $(call GLS_DATA_OF,$$run,0)," \
	  "reset flops $(call GLS_RESET_COUNTS,$(GLS_ENCODER_DIR)), simulation $$((simulated - start)) s," \
	  "changed byte found"
endef

gls-encoder-sv48: gls-encoder-build $(TB_DIR)/retire/$(GLS_PROG).rt
	$(call GLS_ENCODER_RUN,sv48,$(GLS_PROG),$(GLS_CFG),,$(GLS_GROUPS),)

gls-encoder-sv39: gls-encoder-build $(TB_DIR)/retire/$(GLS_STALL_PROG).rt
	$(call GLS_ENCODER_RUN,sv39_stall,$(GLS_STALL_PROG),$(GLS_STALL_CFG),$(GLS_STALL_SET),$(GLS_STALL_GROUPS),+fifo_hold)

gls-encoder-data: gls-encoder-build $(TB_DIR)/retire/$(GLS_DATA_PROG).rt
	$(call GLS_ENCODER_RUN,data,$(GLS_DATA_PROG),$(GLS_CFG),$(GLS_DATA_SET),$(GLS_GROUPS),)

# FABRIC BUILD
# The fabric netlist is sbt_fabric synthesized at two harts, so it takes no
# parameters. A copy of sbt_top without the parameter override of u_fabric
# joins it to the two encoders, each the RTL wrapper sbt_encoder around the
# unit netlists that the units mode takes, and the bench builds sbt_top at
# two harts. The reset check covers the fabric and all six unit instances,
# and its counts add up both harts. The build prints the clock tree levels
# of each unit.
# Icarus evaluates $isunknown of a concatenation wrongly, so the AXI memory
# model is compiled from a copy that tests the reduction XOR instead.
GLS_FABRIC_UNITS = enc_front:$(GLS_FRONT_SOURCE):$(GLS_ROUTED_FRONT) \
  enc_data:$(GLS_DATA_SOURCE):$(GLS_ROUTED_DATA) enc_back:$(GLS_BACK_SOURCE):$(GLS_ROUTED_BACK) \
  fabric:$(GLS_FABRIC_NETLIST):$(GLS_ROUTED_FABRIC)
GLS_FABRIC_ENCODER_UNITS := enc_front enc_data enc_back
GLS_FABRIC_NETLISTS = $(addprefix $(GLS_FABRIC_DIR)/,fabric.v $(addsuffix .v,$(GLS_FABRIC_ENCODER_UNITS)))
GLS_FABRIC_SCOPES = dut.u_fabric $(foreach hart,0 1,$(foreach instance,$(GLS_FRONT_INSTANCE) \
  $(GLS_DATA_INSTANCE) $(GLS_BACK_INSTANCE),dut.g_hart[$(hart)].u_encoder.$(instance)))

gls-fabric-build: flow-home
	@$(GLS_CELL_CHECK)
	@rm -rf $(GLS_FABRIC_DIR)
	@mkdir -p $(GLS_FABRIC_DIR)
	@start=$$(date +%s); \
	$(GLS_WRAPPER_CHECK); \
	for unit in $(GLS_FABRIC_UNITS); do \
	  name=$${unit%%:*}; rest=$${unit#*:}; \
	  $(call GLS_NETLIST_KIND,$$name,$${rest%%:*},$${rest#*:},gls-fabric); \
	  test -s $$source || { echo "FAIL: no $$name netlist $$source (make synth-$$name)"; exit 1; }; \
	  cp $$source $(GLS_FABRIC_DIR)/$$name.v; \
	  echo "$$name $$kind $$source" >> $(GLS_FABRIC_DIR)/netlists.txt; \
	  echo "gls-fabric: $$name from the $$kind netlist $$source"; \
	done; \
	$(PYTHON) dv/gls/gls_clocks.py \
	  --netlist $(foreach unit,$(GLS_FABRIC_ENCODER_UNITS) fabric,$(unit)=$(GLS_FABRIC_DIR)/$(unit).v) || exit 1; \
	sed -e '/^ *sbt_fabric #($$/,/^ *) u_fabric ($$/c\  sbt_fabric u_fabric (' rtl/sbt_top.v \
	  > $(GLS_FABRIC_DIR)/sbt_top_gls.v; \
	grep -q '^  sbt_fabric u_fabric ($$' $(GLS_FABRIC_DIR)/sbt_top_gls.v \
	  || { echo "FAIL: no parameter override of u_fabric found in rtl/sbt_top.v"; exit 1; }; \
	sed -e 's/\$$isunknown({awvalid, wvalid, bready})/((^{awvalid, wvalid, bready}) === 1'"'"'bx)/' \
	  $(GLS_AXI_SLAVE) > $(GLS_FABRIC_DIR)/sbt_tb_axi_slave.sv; \
	grep -q '(^{awvalid, wvalid, bready}) ===' $(GLS_FABRIC_DIR)/sbt_tb_axi_slave.sv \
	  && ! grep -q 'isunknown' $(GLS_FABRIC_DIR)/sbt_tb_axi_slave.sv \
	  || { echo "FAIL: the unknown check of $(GLS_AXI_SLAVE) was not found to rewrite"; exit 1; }; \
	$(PYTHON) dv/gls/gls_cells.py --models $(GLS_CELL_MODELS) $(GLS_MACRO_MODELS) \
	  --netlist $(GLS_FABRIC_NETLISTS) -o $(GLS_FABRIC_DIR)/physical_cells.v || exit 1; \
	$(call GLS_FLOP_MODELS,$(GLS_FABRIC_DIR)); \
	$(PYTHON) dv/gls/gls_flops.py --liberty $(GLS_SEQ_LIBERTY) \
	  --netlist $(GLS_FABRIC_DIR)/fabric.v $(foreach hart,0 1,$(wordlist 2,4,$(GLS_FABRIC_NETLISTS))) \
	  --scope $(GLS_FABRIC_SCOPES) --name fabric $(foreach hart,0 1,$(GLS_FABRIC_ENCODER_UNITS)) \
	  --counts $(GLS_FABRIC_DIR)/reset_counts.txt -o $(GLS_FABRIC_DIR)/reset_flops.svh || exit 1; \
	$(IVERILOG) -g2012 -Irtl/include -Idv/gls -I$(GLS_FABRIC_DIR) -s tb_gls_fabric -o $(GLS_FABRIC_DIR)/tb.vvp \
	  dv/gls/sbt_gls_tb_pkg.sv $(GLS_FABRIC_DIR)/sbt_tb_axi_slave.sv $(GLS_FABRIC_TB) \
	  dv/gls/sbt_gls_replay.sv $(GLS_TOP_RTL) $(GLS_FABRIC_DIR)/sbt_top_gls.v \
	  $(GLS_COMB_MODELS) $(GLS_FABRIC_DIR)/seq_cells.v $(GLS_FABRIC_DIR)/physical_cells.v \
	  $(GLS_FABRIC_NETLISTS) \
	  > $(GLS_FABRIC_DIR)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GLS_FABRIC_DIR)/build.log | tail -20; echo "FAIL: gls-fabric build"; exit 1; }; \
	echo "gls-fabric: build $$(( $$(date +%s) - start )) s"

# FABRIC RUNS
# A run takes its name, group count, plusargs, configuration overrides and,
# for the AXI run, how far from the end of the session the failing burst
# is. The streams are compared even when the simulation reported an error,
# so that one run gives both results.
define GLS_FABRIC_RUN
	@test $(words $(GLS_FABRIC_PROGS)) -eq 2 || { echo "FAIL: GLS_FABRIC_PROGS needs one program a hart"; exit 1; }
	@run=$(GLS_FABRIC_DIR)/$(1); \
	rm -rf $$run; mkdir -p $$run; \
	start=$$(date +%s); \
	hart=0; for prog in $(GLS_FABRIC_PROGS); do \
	  $(PYTHON) dv/gls/gls_stream.py stimulus --retire $(TB_DIR)/retire/$$prog.rt --cfg $(GLS_CFG) \
	    $(addprefix --set ,$(4)) --hart $$hart --groups $(2) --seed $$(( $(GLS_SEED) + hart )) --first-cycle 400 \
	    --out-dir $$run || exit 1; \
	  hart=$$((hart + 1)); \
	done; \
	plusargs="$(3)"; \
	if [ -n "$(5)" ]; then \
	  for hart in 0 1; do \
	    $(PYTHON) model/sbt_model.py encode --records $$run/hart$$hart.rec --decisions $$run/hart$$hart.dec \
	      --cfg $$run/hart$$hart.json -o $$run/model$$hart.bin || exit 1; \
	  done; \
	  burst=$$($(PYTHON) dv/gls/gls_stream.py bursts --back $(5) $$run/model0.bin $$run/model1.bin) || exit 1; \
	  plusargs="$$plusargs +error_burst=$$burst"; \
	fi; \
	$(VVP) -n $(GLS_FABRIC_DIR)/tb.vvp +out_dir=$$run/ +seed=$(GLS_SEED) $$plusargs \
	  $$(cat $$run/hart*.plusargs | sort -u) > $$run/sim.log 2>&1; \
	grep -E 'ERROR|flop unknown|reset flops|groups driven|AXI sink' $$run/sim.log | head -30; \
	simulation=pass; \
	grep -q '^PASS: ' $$run/sim.log \
	  || { echo "FAIL: gls-fabric $(1) simulation, see $$run/sim.log"; simulation=fail; }; \
	simulated=$$(date +%s); \
	test -s $$run/window.txt || { echo "FAIL: gls-fabric $(1) read no sink back"; exit 1; }; \
	$(PYTHON) dv/gls/gls_stream.py window --words $$run/window.txt -o $$run/sink.bin || exit 1; \
	for hart in 0 1; do \
	  $(PYTHON) model/sbt_model.py compare --records $$run/hart$$hart.rec \
	    --decisions $$run/hart$$hart.dec --cfg $$run/hart$$hart.json \
	    --trace $$run/sink.bin --hart $$hart $(if $(5),--full) \
	    || { echo "FAIL: gls-fabric $(1) stream of hart $$hart differs from the model"; exit 1; }; \
	done; \
	for hart in 0 1; do \
	  echo "model/sbt_model.py compare --records $$run/hart$$hart.rec \
	    --decisions $$run/hart$$hart.dec --cfg $$run/hart$$hart.json \
	    --trace $$run/sink_changed.bin --hart $$hart $(if $(5),--full)"; \
	done > $$run/changed.cmd || exit 1; \
	$(PYTHON) dv/gls/gls_stream.py window --words $$run/window.txt --change-byte \
	  -o $$run/sink_changed.bin > /dev/null || exit 1; \
	$(PYTHON) dv/tb/common/expect_mismatch.py $$run/changed.cmd > $$run/changed.log 2>&1 \
	  || { cat $$run/changed.log; echo "FAIL: gls-fabric $(1) compare passed a changed byte"; exit 1; }; \
	echo "gls-fabric $(1): streams match the model, changed byte found, simulation" \
	  "$$((simulated - start)) s"; \
	test $$simulation = pass || exit 1; \
	data="hart 0 $(call GLS_DATA_OF,$$run,0), hart 1 $(call GLS_DATA_OF,$$run,1)"; \
	flops="reset flops $(call GLS_RESET_COUNTS,$(GLS_FABRIC_DIR)) over both harts"; \
	if [ "$$(awk '$$2 == "routed"' $(GLS_FABRIC_DIR)/netlists.txt | wc -l)" -eq 4 ]; then \
	  echo "PASS: gls-fabric $(1) on the routed netlists of enc_front, enc_data, enc_back and fabric," \
	    "$(2) groups a hart of $(GLS_FABRIC_PROGS), $$data, $$flops"; \
	else \
	  echo "PASS: gls-fabric $(1) ($(call GLS_KINDS,$(GLS_FABRIC_DIR)), so not the routed sign-off)," \
	    "$(2) groups a hart of $(GLS_FABRIC_PROGS), $$data, $$flops"; \
	fi
endef

gls-fabric-buffer: gls-fabric-build $(addprefix $(TB_DIR)/retire/,$(addsuffix .rt,$(GLS_FABRIC_PROGS)))
	$(call GLS_FABRIC_RUN,buffer,$(GLS_BUFFER_GROUPS),,$(GLS_FABRIC_DATA_SET),)

# W is ready 70% of cycles, responses take 100 to 400 fabric cycles, and
# burst GLS_AXI_ERROR_BACK from the end of the session returns SLVERR.
# BMAP 1 without cache or return stack gives several times the bytes of
# sv48, so the session writes enough bursts for some to be in flight at
# the error.
gls-fabric-axi: gls-fabric-build $(addprefix $(TB_DIR)/retire/,$(addsuffix .rt,$(GLS_FABRIC_PROGS)))
	$(call GLS_FABRIC_RUN,axi,$(GLS_AXI_GROUPS),+sink_axi,$(GLS_AXI_SET) $(GLS_AXI_DATA_SET),$(GLS_AXI_ERROR_BACK))
