[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang sbt_sync.v sbt_sync_gate.v sbt_sync_count.v sbt_sync_view.sv sbt_sync_m066_miter.sv --top sbt_sync_m066_miter
prep -top sbt_sync_m066_miter

[files]
gold/sbt_sync.v
gate/sbt_sync_gate.v
gold/sbt_sync_count.v
include/sbt_defs.vh
include/sbt_fe_defs.vh
include/sbt_canonical.vh
sbt_sync_view.sv
sbt_sync_m066_miter.sv
