FORMAL_AXI_DIR := build/formal/axi
FORMAL_AXI_SRC := formal/axi/axi.sby formal/axi/sbt_axi_formal.sv rtl/fabric/sbt_axi_count.v \
  rtl/fabric/sbt_axi_writer.v rtl/include/sbt_defs.vh rtl/include/sbt_fab_defs.vh \
  rtl/include/sbt_axi_defs.vh

FORMAL_TARGETS += formal-axi

.PHONY: formal-axi

# sby reads its file list relative to the folder it runs in, and a proof that
# ends undecided or on its time limit exits non-zero.
formal-axi: $(FORMAL_AXI_SRC)
	@mkdir -p $(FORMAL_AXI_DIR)
	cd formal/axi && sby -f -d $(abspath $(FORMAL_AXI_DIR))/prove axi.sby prove \
	  > $(abspath $(FORMAL_AXI_DIR))/prove.log 2>&1 \
	  || { tail -20 $(abspath $(FORMAL_AXI_DIR))/prove.log; exit 1; }
	@grep -h -E 'summary|DONE' $(FORMAL_AXI_DIR)/prove.log | tail -4
