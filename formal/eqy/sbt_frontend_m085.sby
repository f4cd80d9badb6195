[tasks]
state
difference

[options]
state: mode prove
state: depth 1
difference: mode cover
difference: depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
# The macros of the barrier queue are removed, so their read data is free.
read_slang -I include --blackboxed-module fakeregfile_64x64 sbt_sync_cell.v sbt_timebase.v sbt_timebase_gate.v sbt_frontend.v sbt_ingress.v sbt_filter.v sbt_sync.v sbt_sync_count.v sbt_ras.v sbt_bmap.v sbt_items.v sbt_bq.v sbt_ram_rf.v fakeregfile_64x64.v sbt_frontend_m085_miter.sv --top sbt_frontend_m085_miter
hierarchy -top sbt_frontend_m085_miter
proc
flatten
delete t:fakeregfile_64x64
prep -top sbt_frontend_m085_miter

[files]
include/sbt_defs.vh include/sbt_defs.vh
include/sbt_fe_defs.vh include/sbt_fe_defs.vh
include/sbt_canonical.vh include/sbt_canonical.vh
include/sbt_regs.vh include/sbt_regs.vh
sbt_sync_cell.v gold/sbt_sync_cell.v
sbt_timebase.v gold/sbt_timebase.v
sbt_timebase_gate.v gate/sbt_timebase_gate.v
sbt_frontend.v gold/sbt_frontend.v
sbt_ingress.v gold/sbt_ingress.v
sbt_filter.v gold/sbt_filter.v
sbt_sync.v gold/sbt_sync.v
sbt_sync_count.v gold/sbt_sync_count.v
sbt_ras.v gold/sbt_ras.v
sbt_bmap.v gold/sbt_bmap.v
sbt_items.v gold/sbt_items.v
sbt_bq.v gold/sbt_bq.v
sbt_ram_rf.v gold/sbt_ram_rf.v
fakeregfile_64x64.v gold/fakeregfile_64x64.v
sbt_frontend_m085_miter.sv sbt_frontend_m085_miter.sv
sbt_frontend_m085_pairs.svh sbt_frontend_m085_pairs.svh
