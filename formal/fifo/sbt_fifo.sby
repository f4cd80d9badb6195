[tasks]
prove
wide
cover

[options]
prove: mode prove
prove: timeout 1800
wide: mode prove
wide: timeout 1800
cover: mode cover
cover: depth 60
# Traces are made by simulating each witness, which is much faster than
# reading every signal back from the solver.
vcd_sim on

[engines]
prove: abc pdr
wide: abc pdr
cover: smtbmc bitwuzla

[script]
# Every flop becomes a single-clock flop whose load enable is its clock net
# (sbt_clock_enable_map.v), after memories are mapped to flops. The harness
# drives the clock nets as enables.
prove: read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v fakeregfile_formal.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v sbt_enc_fifo.v sbt_fifo_formal.sv --top sbt_fifo_formal
cover: read_slang sbt_tick_ratio.sv sbt_sync_cell_meta.v fakeregfile_formal.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v sbt_enc_fifo.v sbt_fifo_formal.sv --top sbt_fifo_formal
wide: read_slang -D RATIO_WIDE sbt_tick_ratio.sv sbt_sync_cell_meta.v fakeregfile_formal.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v sbt_enc_fifo.v sbt_fifo_formal.sv --top sbt_fifo_formal
hierarchy -top sbt_fifo_formal
proc
flatten
memory -nomap
memory_map
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
prep -top sbt_fifo_formal

[files]
../common/sbt_clock_enable_map.v
../common/sbt_sync_cell_meta.v
../common/sbt_tick_ratio.sv
fakeregfile_formal.v
sbt_fifo_formal.sv
../../rtl/include/sbt_defs.vh
../../rtl/include/sbt_fab_defs.vh
../../rtl/lib/sbt_reset_sync.v
../../rtl/lib/sbt_reset_bridge.v
../../rtl/lib/sbt_ram_2c.v
../../rtl/fabric/sbt_enc_fifo.v
