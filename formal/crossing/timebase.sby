[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40
timeout 600

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
# Clocks become load enables, as in the FIFO proof.
read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_timebase.v sbt_timebase_formal.sv --top sbt_timebase_formal
hierarchy -top sbt_timebase_formal
proc
flatten
memory -nomap
memory_map
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_timebase_formal

[files]
../common/sbt_clock_enable_map.v
../common/sbt_sync_cell_meta.v
../common/sbt_tick_ratio.sv
sbt_timebase_formal.sv
../../rtl/include/sbt_defs.vh
../../rtl/lib/sbt_reset_sync.v
../../rtl/encoder/sbt_timebase.v
