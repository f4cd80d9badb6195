FORMAL_DIR := build/formal

.PHONY: formal-fifo
formal-fifo:
	@mkdir -p $(FORMAL_DIR)
	cd formal/fifo && sby -f sbt_fifo.sby -d ../../$(FORMAL_DIR)/fifo_bmc bmc
	cd formal/fifo && sby -f sbt_fifo.sby -d ../../$(FORMAL_DIR)/fifo_cover cover

include formal/funnel/funnel.mk
include formal/axi/axi.mk
