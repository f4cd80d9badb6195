[tasks]
lag
difference

[options]
lag: mode prove
lag: depth 2
difference: mode cover
difference: depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I include sbt_sync_cell.v sbt_reset_bridge.v sbt_reset_bridge_gate.v sbt_bridge_m094_miter.sv --top sbt_bridge_m094_miter
prep -top sbt_bridge_m094_miter

[files]
include/sbt_fab_defs.vh include/sbt_fab_defs.vh
sbt_sync_cell.v gold/sbt_sync_cell.v
sbt_reset_bridge.v gold/sbt_reset_bridge.v
sbt_reset_bridge_gate.v gate/sbt_reset_bridge_gate.v
sbt_bridge_m094_miter.sv sbt_bridge_m094_miter.sv
