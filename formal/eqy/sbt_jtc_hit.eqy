[gold]
read_slang -I include -G VIEW_INDEX=0 gold/sbt_jtc.v sbt_jtc_view.sv --top sbt_jtc_view
prep -top sbt_jtc_view
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[gate]
read_slang -I include -G VIEW_INDEX=0 gate/sbt_jtc.v sbt_jtc_view.sv --top sbt_jtc_view
prep -top sbt_jtc_view
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[strategy sby]
use sby
depth 2
engine smtbmc yices
