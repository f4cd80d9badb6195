BUILD_DIR ?= build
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

.PHONY: gls gls-encoder

gls: gls-encoder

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
