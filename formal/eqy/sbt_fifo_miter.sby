[tasks]
m100

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
# Clocks become load enables, as in the FIFO proof. The gate copy of the
# FIFO is the mutated file with its module renamed.
m100: read_slang sbt_sync_cell_meta.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v fakeregfile_miter.v sbt_enc_fifo.v sbt_enc_fifo_gate.v sbt_fifo_miter.sv --top sbt_fifo_miter
hierarchy -top sbt_fifo_miter
proc
flatten
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_fifo_miter

[files]
sbt_clock_enable_map.v
sbt_sync_cell_meta.v
sbt_reset_sync.v
sbt_reset_bridge.v
sbt_ram_2c.v
sbt_defs.vh
sbt_fab_defs.vh
fakeregfile_miter.v
sbt_fifo_miter.sv
sbt_enc_fifo.v
sbt_enc_fifo_gate.v
