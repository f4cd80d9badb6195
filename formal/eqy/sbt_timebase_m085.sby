[tasks]
state
difference

[options]
state: mode prove
state: depth 1
difference: mode cover
difference: depth 4
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I include sbt_sync_cell.v sbt_timebase.v sbt_timebase_gate.v sbt_timebase_m085_miter.sv --top sbt_timebase_m085_miter
prep -top sbt_timebase_m085_miter

[files]
include/sbt_defs.vh include/sbt_defs.vh
sbt_sync_cell.v gold/sbt_sync_cell.v
sbt_timebase.v gold/sbt_timebase.v
sbt_timebase_gate.v gate/sbt_timebase_gate.v
sbt_timebase_m085_miter.sv sbt_timebase_m085_miter.sv
