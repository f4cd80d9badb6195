[options]
# The witnesses need a bring-up, a short reset of one domain and a second
# bring-up, about 40 steps. Checks before step 40 are skipped, because
# proving a cover unreachable at each early depth is what costs time.
mode cover
depth 48
skip 40
timeout 600

[engines]
smtbmc yices

[script]
# Clocks become load enables, as in the FIFO proof. The gate copy of the
# FIFO is the original file renamed, with both bridges of the mutated copy.
read_slang -I include sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_reset_bridge.v sbt_reset_bridge_gate.v sbt_ram_2c.v fakeregfile_m094.v sbt_enc_fifo.v sbt_enc_fifo_gate.v sbt_fifo_m094_miter.sv --top sbt_fifo_m094_miter
hierarchy -top sbt_fifo_m094_miter
proc
flatten
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_fifo_m094_miter

[files]
include/sbt_defs.vh include/sbt_defs.vh
include/sbt_fab_defs.vh include/sbt_fab_defs.vh
sbt_tick_ratio.sv
sbt_clock_enable_map.v
sbt_sync_cell_meta.v
sbt_reset_sync.v gold/sbt_reset_sync.v
sbt_reset_bridge.v gold/sbt_reset_bridge.v
sbt_reset_bridge_gate.v gate/sbt_reset_bridge_gate.v
sbt_ram_2c.v gold/sbt_ram_2c.v
sbt_enc_fifo.v gold/sbt_enc_fifo.v
sbt_enc_fifo_gate.v gate/sbt_enc_fifo_gate.v
fakeregfile_m094.v
sbt_fifo_m094_miter.sv
