[tasks]
bmc
cover

[options]
# A clock half period takes one or two steps, so 60 steps are 15 to 30
# cycles of each clock. That covers start-up from reset, resets at any time
# during it, the first frames and the first flush, but not a reset after
# delivered data followed by a second delivery, which needs about 90 steps.
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 60
multiclock on

[engines]
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_verilog -formal sbt_sync_cell_meta.v fakeregfile_formal.v
read_verilog -I . sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v sbt_enc_fifo.v
read_verilog -formal -sv sbt_fifo_formal.sv
prep -top sbt_fifo_formal

[files]
sbt_sync_cell_meta.v
fakeregfile_formal.v
sbt_fifo_formal.sv
../../rtl/include/sbt_defs.vh
../../rtl/include/sbt_fab_defs.vh
../../rtl/lib/sbt_reset_sync.v
../../rtl/lib/sbt_reset_bridge.v
../../rtl/lib/sbt_ram_2c.v
../../rtl/fabric/sbt_enc_fifo.v
