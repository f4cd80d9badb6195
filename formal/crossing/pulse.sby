[tasks]
prove
spaced
cover

[options]
prove: mode prove
spaced: mode prove
cover: mode cover
cover: depth 60
timeout 600

[engines]
prove: abc pdr
spaced: abc pdr
cover: smtbmc bitwuzla

[script]
# Clocks become load enables, as in the FIFO proof.
prove: read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_pulse_sync.v sbt_pulse_formal.sv --top sbt_pulse_formal
cover: read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_pulse_sync.v sbt_pulse_formal.sv --top sbt_pulse_formal
spaced: read_slang -D SPACED sbt_tick_ratio.sv sbt_sync_cell_meta.v sbt_reset_sync.v sbt_pulse_sync.v sbt_pulse_formal.sv --top sbt_pulse_formal
hierarchy -top sbt_pulse_formal
proc
flatten
memory -nomap
memory_map
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_pulse_formal

[files]
../common/sbt_clock_enable_map.v
../common/sbt_sync_cell_meta.v
../common/sbt_tick_ratio.sv
sbt_pulse_formal.sv
../../rtl/include/sbt_fab_defs.vh
../../rtl/lib/sbt_reset_sync.v
../../rtl/lib/sbt_pulse_sync.v
