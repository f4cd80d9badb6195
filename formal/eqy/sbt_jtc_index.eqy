[gold]
read_slang -I include -G VIEW_INDEX=1 gold/sbt_jtc.v sbt_jtc_view.sv --top sbt_jtc_view
prep -top sbt_jtc_view
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[gate]
read_slang -I include -G VIEW_INDEX=1 gate/sbt_jtc.v sbt_jtc_view.sv --top sbt_jtc_view
prep -top sbt_jtc_view
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

# The index registers and their hits are compared together from reset.
[match sbt_jtc_view]
gold-nomatch u_jtc.op_index_s3
gate-nomatch u_jtc.op_index_s3
gold-nomatch jtc_index_s3
gate-nomatch jtc_index_s3
gold-nomatch u_jtc.op_hit_s3
gate-nomatch u_jtc.op_hit_s3
gold-nomatch jtc_hit_s3
gate-nomatch jtc_hit_s3

[strategy sby]
use sby
depth 2
engine smtbmc yices
