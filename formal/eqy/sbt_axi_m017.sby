[options]
mode prove
depth 2
timeout 300

[engines]
smtbmc bitwuzla

[script]
read_slang -I include gold/sbt_axi_writer.v gate/sbt_axi_writer.v sbt_axi_count.v sbt_axi_m017_miter.sv --top sbt_axi_m017_miter
prep -top sbt_axi_m017_miter
# The staging RAM goes to flops, which made the induction about three times
# faster with bitwuzla.
memory_map
opt -fast

[files]
include/sbt_defs.vh include/sbt_defs.vh
include/sbt_fab_defs.vh include/sbt_fab_defs.vh
include/sbt_axi_defs.vh include/sbt_axi_defs.vh
gold/sbt_axi_writer.v gold/sbt_axi_writer.v
gate/sbt_axi_writer.v gate/sbt_axi_writer.v
sbt_axi_count.v gold/sbt_axi_count.v
sbt_axi_m017_miter.sv sbt_axi_m017_miter.sv
