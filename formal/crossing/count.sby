[tasks]
resets
cover

[options]
resets: mode bmc
resets: depth 30
cover: mode cover
cover: depth 60
timeout 600

[engines]
resets: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# Clocks become load enables, as in the FIFO proof.
resets: read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v fakeregfile_formal.v sbt_enc_fifo.v sbt_count_formal.sv --top sbt_count_formal
cover: read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v fakeregfile_formal.v sbt_enc_fifo.v sbt_count_formal.sv --top sbt_count_formal
hierarchy -top sbt_count_formal
proc
flatten
memory -nomap
memory_map
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_count_formal

[files]
../common/sbt_clock_enable_map.v
../common/sbt_sync_cell_meta.v
../common/sbt_tick_ratio.sv
sbt_count_formal.sv
../../rtl/include/sbt_fab_defs.vh
../../rtl/lib/sbt_reset_sync.v
../../rtl/lib/sbt_reset_bridge.v
../../rtl/lib/sbt_ram_2c.v
../fifo/fakeregfile_formal.v
../../rtl/fabric/sbt_enc_fifo.v
../../rtl/include/sbt_defs.vh
