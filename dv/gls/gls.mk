BUILD_DIR ?= build
TB_DIR ?= $(BUILD_DIR)/tb
PYTHON ?= python3
IVERILOG ?= iverilog
VVP ?= vvp

# NETLISTS AND CELLS
# The netlists default to those of make synth-encoder_flat and make
# synth-fabric. The platform's cell models run in Icarus as they are, since
# Icarus drives the delayed nets of their timing checks as copies of the
# pins. dff.v and empty.v of the same folder are stand-ins for other tools
# and are left out.
GLS_DIR := $(BUILD_DIR)/gls
GLS_SYN_RESULTS := $(BUILD_DIR)/syn/results/asap7/sbt
GLS_ENCODER_NETLIST ?= $(GLS_SYN_RESULTS)/encoder_flat/1_2_yosys.v
GLS_FABRIC_NETLIST ?= $(GLS_SYN_RESULTS)/fabric/1_2_yosys.v
GLS_PLATFORM = $(FLOW_HOME)/platforms/asap7
GLS_CELL_MODELS = $(filter-out %/dff.v %/empty.v,$(wildcard $(GLS_PLATFORM)/verilog/stdcell/*.v))
GLS_SEQ_LIBERTY = $(wildcard $(GLS_PLATFORM)/lib/NLDM/asap7sc7p5t_SEQ_RVT_SS_nldm_*.lib)
GLS_MACRO_MODELS := rtl/lib/sim/fakeregfile_64x64.v rtl/lib/sim/fakeregfile_128x64.v \
  rtl/lib/sim/fakeram_256x128.v

# REPLAY
GLS_PROG ?= interp_switch
GLS_CFG ?= dv/tests/cases/cfg/sv48.json
GLS_GROUPS ?= 3000
GLS_SEED ?= 1
GLS_ENCODER_DIR := $(GLS_DIR)/encoder
GLS_ENCODER_TB := dv/gls/tb_gls_encoder.sv

GLS_FABRIC_DIR := $(GLS_DIR)/fabric
GLS_FABRIC_TB := dv/gls/tb_gls_fabric.sv
GLS_FABRIC_PROGS ?= interp_switch sort_quick
GLS_TOP_LIST := rtl/sbt_top.f
GLS_TOP_RTL = $(filter-out rtl/fabric/% rtl/sbt_top.v, \
  $(shell sed -n 's/^\([^+-].*\.v\)$$/\1/p' $(GLS_TOP_LIST)))

.PHONY: gls gls-encoder gls-fabric

gls: gls-encoder gls-fabric

# A failing step stops the recipe, so the summary line is printed only
# when the simulation, the compare and the changed-byte compare all gave
# their expected result.
gls-encoder: flow-home $(TB_DIR)/retire/$(GLS_PROG).rt
	@test -s "$(GLS_ENCODER_NETLIST)" \
	  || { echo "FAIL: no encoder netlist $(GLS_ENCODER_NETLIST) (make synth-encoder_flat)"; exit 1; }
	@test -n "$(GLS_CELL_MODELS)" -a -n "$(GLS_SEQ_LIBERTY)" \
	  || { echo "FAIL: no ASAP7 cell models or Liberty file under $(GLS_PLATFORM)"; exit 1; }
	@rm -rf $(GLS_ENCODER_DIR)
	@mkdir -p $(GLS_ENCODER_DIR)/run
	@start=$$(date +%s); \
	$(PYTHON) dv/gls/gls_flops.py --liberty $(GLS_SEQ_LIBERTY) --netlist $(GLS_ENCODER_NETLIST) \
	  -o $(GLS_ENCODER_DIR)/reset_flops.svh || exit 1; \
	$(PYTHON) dv/gls/gls_stream.py stimulus --retire $(TB_DIR)/retire/$(GLS_PROG).rt --cfg $(GLS_CFG) \
	  --groups $(GLS_GROUPS) --seed $(GLS_SEED) --out-dir $(GLS_ENCODER_DIR)/run || exit 1; \
	$(IVERILOG) -g2012 -Irtl/include -I$(GLS_ENCODER_DIR) -s tb_gls_encoder -o $(GLS_ENCODER_DIR)/tb.vvp \
	  $(GLS_ENCODER_TB) dv/gls/sbt_gls_replay.sv $(GLS_CELL_MODELS) $(GLS_MACRO_MODELS) $(GLS_ENCODER_NETLIST) \
	  > $(GLS_ENCODER_DIR)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GLS_ENCODER_DIR)/build.log | tail -20; echo "FAIL: gls-encoder build"; exit 1; }; \
	built=$$(date +%s); \
	$(VVP) -n $(GLS_ENCODER_DIR)/tb.vvp +out_dir=$(GLS_ENCODER_DIR)/run/ \
	  $$(cat $(GLS_ENCODER_DIR)/run/hart0.plusargs) > $(GLS_ENCODER_DIR)/sim.log 2>&1; \
	grep -E 'ERROR|flop unknown|reset flops|groups driven' $(GLS_ENCODER_DIR)/sim.log | head -30; \
	grep -q '^PASS: ' $(GLS_ENCODER_DIR)/sim.log \
	  || { echo "FAIL: gls-encoder simulation, see $(GLS_ENCODER_DIR)/sim.log"; exit 1; }; \
	simulated=$$(date +%s); \
	$(PYTHON) dv/gls/gls_stream.py image --words $(GLS_ENCODER_DIR)/run/words.txt \
	  -o $(GLS_ENCODER_DIR)/run/sink.bin || exit 1; \
	$(PYTHON) model/sbt_model.py compare --records $(GLS_ENCODER_DIR)/run/hart0.rec \
	  --decisions $(GLS_ENCODER_DIR)/run/hart0.dec --cfg $(GLS_CFG) \
	  --trace $(GLS_ENCODER_DIR)/run/sink.bin --hart 0 \
	  || { echo "FAIL: gls-encoder stream differs from the model"; exit 1; }; \
	$(PYTHON) dv/gls/gls_stream.py image --words $(GLS_ENCODER_DIR)/run/words.txt --change-byte \
	  -o $(GLS_ENCODER_DIR)/run/sink_changed.bin > /dev/null || exit 1; \
	echo "model/sbt_model.py compare --records $(GLS_ENCODER_DIR)/run/hart0.rec \
	  --decisions $(GLS_ENCODER_DIR)/run/hart0.dec --cfg $(GLS_CFG) \
	  --trace $(GLS_ENCODER_DIR)/run/sink_changed.bin --hart 0" > $(GLS_ENCODER_DIR)/run/changed.cmd; \
	$(PYTHON) dv/tb/common/expect_mismatch.py $(GLS_ENCODER_DIR)/run/changed.cmd \
	  > $(GLS_ENCODER_DIR)/changed.log 2>&1 \
	  || { cat $(GLS_ENCODER_DIR)/changed.log; echo "FAIL: gls-encoder compare passed a changed byte"; exit 1; }; \
	echo "PASS: gls-encoder, $(GLS_GROUPS) groups of $(GLS_PROG), build $$((built - start)) s," \
	  "simulation $$((simulated - built)) s, changed byte found"

# The fabric netlist is sbt_fabric synthesized at two harts, so it takes no
# parameters. A copy of sbt_top without the parameter override of u_fabric
# joins it to the RTL encoders, and the bench builds sbt_top at two harts.
# The streams are compared even when the simulation reported an error, so
# that one run gives both results.
gls-fabric: flow-home $(addprefix $(TB_DIR)/retire/,$(addsuffix .rt,$(GLS_FABRIC_PROGS)))
	@test -s "$(GLS_FABRIC_NETLIST)" \
	  || { echo "FAIL: no fabric netlist $(GLS_FABRIC_NETLIST) (make synth-fabric)"; exit 1; }
	@test -n "$(GLS_CELL_MODELS)" -a -n "$(GLS_SEQ_LIBERTY)" \
	  || { echo "FAIL: no ASAP7 cell models or Liberty file under $(GLS_PLATFORM)"; exit 1; }
	@test $(words $(GLS_FABRIC_PROGS)) -eq 2 || { echo "FAIL: GLS_FABRIC_PROGS needs one program a hart"; exit 1; }
	@rm -rf $(GLS_FABRIC_DIR)
	@mkdir -p $(GLS_FABRIC_DIR)/run
	@start=$$(date +%s); \
	sed -e '/^ *sbt_fabric #($$/,/^ *) u_fabric ($$/c\  sbt_fabric u_fabric (' rtl/sbt_top.v \
	  > $(GLS_FABRIC_DIR)/sbt_top_gls.v; \
	grep -q '^  sbt_fabric u_fabric ($$' $(GLS_FABRIC_DIR)/sbt_top_gls.v \
	  || { echo "FAIL: no parameter override of u_fabric found in rtl/sbt_top.v"; exit 1; }; \
	$(PYTHON) dv/gls/gls_flops.py --liberty $(GLS_SEQ_LIBERTY) --netlist $(GLS_FABRIC_NETLIST) \
	  --scope dut.u_fabric -o $(GLS_FABRIC_DIR)/reset_flops.svh || exit 1; \
	hart=0; for prog in $(GLS_FABRIC_PROGS); do \
	  $(PYTHON) dv/gls/gls_stream.py stimulus --retire $(TB_DIR)/retire/$$prog.rt --cfg $(GLS_CFG) \
	    --hart $$hart --groups $(GLS_GROUPS) --seed $$(( $(GLS_SEED) + hart )) --first-cycle 400 \
	    --out-dir $(GLS_FABRIC_DIR)/run || exit 1; \
	  hart=$$((hart + 1)); \
	done; \
	$(IVERILOG) -g2012 -Irtl/include -I$(GLS_FABRIC_DIR) -s tb_gls_fabric -o $(GLS_FABRIC_DIR)/tb.vvp \
	  $(GLS_FABRIC_TB) dv/gls/sbt_gls_replay.sv $(GLS_TOP_RTL) $(GLS_FABRIC_DIR)/sbt_top_gls.v \
	  $(GLS_CELL_MODELS) $(GLS_FABRIC_NETLIST) > $(GLS_FABRIC_DIR)/build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GLS_FABRIC_DIR)/build.log | tail -20; echo "FAIL: gls-fabric build"; exit 1; }; \
	built=$$(date +%s); \
	$(VVP) -n $(GLS_FABRIC_DIR)/tb.vvp +out_dir=$(GLS_FABRIC_DIR)/run/ \
	  $$(cat $(GLS_FABRIC_DIR)/run/hart*.plusargs | sort -u) > $(GLS_FABRIC_DIR)/sim.log 2>&1; \
	grep -E 'ERROR|flop unknown|reset flops|groups driven' $(GLS_FABRIC_DIR)/sim.log | head -30; \
	simulation=pass; \
	grep -q '^PASS: ' $(GLS_FABRIC_DIR)/sim.log \
	  || { echo "FAIL: gls-fabric simulation, see $(GLS_FABRIC_DIR)/sim.log"; simulation=fail; }; \
	simulated=$$(date +%s); \
	test -s $(GLS_FABRIC_DIR)/run/window.txt || { echo "FAIL: gls-fabric read no buffer back"; exit 1; }; \
	$(PYTHON) dv/gls/gls_stream.py window --words $(GLS_FABRIC_DIR)/run/window.txt \
	  -o $(GLS_FABRIC_DIR)/run/sink.bin || exit 1; \
	for hart in 0 1; do \
	  $(PYTHON) model/sbt_model.py compare --records $(GLS_FABRIC_DIR)/run/hart$$hart.rec \
	    --decisions $(GLS_FABRIC_DIR)/run/hart$$hart.dec --cfg $(GLS_CFG) \
	    --trace $(GLS_FABRIC_DIR)/run/sink.bin --hart $$hart \
	    || { echo "FAIL: gls-fabric stream of hart $$hart differs from the model"; exit 1; }; \
	done; \
	for hart in 0 1; do \
	  echo "model/sbt_model.py compare --records $(GLS_FABRIC_DIR)/run/hart$$hart.rec \
	    --decisions $(GLS_FABRIC_DIR)/run/hart$$hart.dec --cfg $(GLS_CFG) \
	    --trace $(GLS_FABRIC_DIR)/run/sink_changed.bin --hart $$hart"; \
	done > $(GLS_FABRIC_DIR)/run/changed.cmd || exit 1; \
	$(PYTHON) dv/gls/gls_stream.py window --words $(GLS_FABRIC_DIR)/run/window.txt --change-byte \
	  -o $(GLS_FABRIC_DIR)/run/sink_changed.bin > /dev/null || exit 1; \
	$(PYTHON) dv/tb/common/expect_mismatch.py $(GLS_FABRIC_DIR)/run/changed.cmd \
	  > $(GLS_FABRIC_DIR)/changed.log 2>&1 \
	  || { cat $(GLS_FABRIC_DIR)/changed.log; echo "FAIL: gls-fabric compare passed a changed byte"; exit 1; }; \
	echo "gls-fabric: streams match the model, changed byte found, build $$((built - start)) s," \
	  "simulation $$((simulated - built)) s"; \
	test $$simulation = pass || exit 1; \
	echo "PASS: gls-fabric, $(GLS_GROUPS) groups a hart of $(GLS_FABRIC_PROGS)"
