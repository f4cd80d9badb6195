[tasks]
order
layout
progress
flush
discard
start
turn
cover

[options]
order: mode prove
order: depth 3
layout: mode prove
layout: depth 3
progress: mode prove
progress: depth 3
flush: mode prove
flush: depth 3
discard: mode prove
discard: depth 3
start: mode prove
start: depth 3
turn: mode prove
turn: depth 3
cover: mode cover
cover: depth 40
timeout 1800

[engines]
smtbmc yices

[script]
order: read_slang -D FUNNEL_ORDER sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
layout: read_slang -D FUNNEL_LAYOUT sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
progress: read_slang -D FUNNEL_PROGRESS sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
flush: read_slang -D FUNNEL_FLUSH sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
discard: read_slang -D FUNNEL_DISCARD sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
start: read_slang -D FUNNEL_START sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
turn: read_slang -D FUNNEL_TURN sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
cover: read_slang -D FUNNEL_COVER -G WEIGHT_MAX=1 sbt_funnel.v sbt_funnel_formal.sv --top sbt_funnel_formal
prep -top sbt_funnel_formal

[files]
../../rtl/include/sbt_defs.vh
../../rtl/include/sbt_fab_defs.vh
../../rtl/fabric/sbt_funnel.v
sbt_funnel_formal.sv
