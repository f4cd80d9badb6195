UNIT_AXI_DIR := build/unit/axi
UNIT_AXI_SEEDS := 1 2 3
UNIT_AXI_RTL := rtl/fabric/sbt_axi_count.v rtl/fabric/sbt_axi_writer.v
UNIT_AXI_SRC := dv/unit/axi/tb_sbt_axi_writer.sv $(UNIT_AXI_RTL) dv/sva/sbt_axi_sva.sv
UNIT_AXI_INC := rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh rtl/include/sbt_axi_defs.vh

.PHONY: unit-axi

# Registers start from random values, so nothing may rely on an initial state.
$(UNIT_AXI_DIR)/tb_sbt_axi_writer: $(UNIT_AXI_SRC) $(UNIT_AXI_INC)
	mkdir -p $(UNIT_AXI_DIR)
	verilator --binary --timing --assert -j $(JOBS) $(UNIT_CACHE_FLAGS) -Wno-fatal -Irtl/include \
	  --x-assign unique --x-initial unique --top-module tb_sbt_axi_writer \
	  -Mdir $(UNIT_AXI_DIR) -o tb_sbt_axi_writer $(UNIT_AXI_SRC)

unit-axi: $(UNIT_AXI_DIR)/tb_sbt_axi_writer
	@for seed in $(UNIT_AXI_SEEDS); do \
	  $(UNIT_AXI_DIR)/tb_sbt_axi_writer +seed=$$seed +verilator+seed+$$seed +verilator+rand+reset+2 \
	    > $(UNIT_AXI_DIR)/seed_$$seed.log 2>&1; \
	  status=$$?; grep -h -E '^(PASS|FAIL|throughput:)' $(UNIT_AXI_DIR)/seed_$$seed.log; \
	  if [ $$status -ne 0 ] || ! grep -q '^PASS' $(UNIT_AXI_DIR)/seed_$$seed.log; then \
	    grep -m 20 -E 'Error|ERROR|FAIL|Assertion' $(UNIT_AXI_DIR)/seed_$$seed.log; exit 1; fi; \
	done
