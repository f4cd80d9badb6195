[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -I include -D SBT_ROW_M118 sbt_frontend.v sbt_frontend_gate.v sbt_ingress.v sbt_filter.v sbt_sync.v sbt_sync_count.v sbt_ras.v sbt_bmap.v sbt_items.v sbt_items_gate.v sbt_items_m116_m118_miter.sv --top sbt_items_m116_m118_miter
hierarchy -top sbt_items_m116_m118_miter
proc
flatten
prep -top sbt_items_m116_m118_miter

[files]
include include
gold/sbt_frontend.v
gate/sbt_frontend_gate.v
gold/sbt_ingress.v
gold/sbt_filter.v
gold/sbt_sync.v
gold/sbt_sync_count.v
gold/sbt_ras.v
gold/sbt_bmap.v
gold/sbt_items.v
gate/sbt_items_gate.v
sbt_items_m116_m118_miter.sv
sbt_items_m116_m118_pairs.svh
