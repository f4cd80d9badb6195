[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 48
timeout 1500

[engines]
smtbmc yices

[script]
read_slang sbt_axi_count.v sbt_axi_writer.v sbt_axi_formal.sv --top sbt_axi_formal
prep -top sbt_axi_formal

[files]
../../rtl/include/sbt_defs.vh
../../rtl/include/sbt_fab_defs.vh
../../rtl/include/sbt_axi_defs.vh
../../rtl/fabric/sbt_axi_count.v
../../rtl/fabric/sbt_axi_writer.v
sbt_axi_formal.sv
