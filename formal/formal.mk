include formal/fifo/fifo.mk
include formal/crossing/crossing.mk
include formal/funnel/funnel.mk
include formal/axi/axi.mk
include formal/eqy/eqy.mk
include formal/former/former.mk
