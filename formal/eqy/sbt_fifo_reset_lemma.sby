[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc yices

[script]
# Clocks become load enables, as in the FIFO proof.
read_slang sbt_sync_cell_meta.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v fakeregfile_lemma.v sbt_enc_fifo.v sbt_fifo_reset_lemma.sv --top sbt_fifo_reset_lemma
hierarchy -top sbt_fifo_reset_lemma
proc
flatten
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_fifo_reset_lemma

[files]
sbt_clock_enable_map.v
sbt_sync_cell_meta.v
sbt_reset_sync.v
sbt_reset_bridge.v
sbt_ram_2c.v
sbt_defs.vh
sbt_fab_defs.vh
fakeregfile_lemma.v
sbt_fifo_reset_lemma.sv
sbt_enc_fifo.v
