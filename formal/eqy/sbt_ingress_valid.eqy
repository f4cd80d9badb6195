[gold]
read_slang -I include gold/sbt_ingress.v sbt_ingress_view.sv --top sbt_ingress_view
prep -top sbt_ingress_view
memory_map
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[gate]
read_slang -I include gate/sbt_ingress.v sbt_ingress_view.sv --top sbt_ingress_view
prep -top sbt_ingress_view
memory_map
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

# The stage 4 lanes lose their reset in the gate, and they are compared only
# under the session flop, so the session and the lane walk that reads the
# lanes stay unmatched. One partition holds the whole ingress, so that the
# session keeps its relation to the lanes through the induction.
[match sbt_ingress_view]
gold-nomatch u_ingress.sbt_ing_valid_s4
gold-nomatch u_ingress.sbt_ing_session_q
gold-nomatch u_ingress.sbt_ing_present_s4
gold-nomatch u_ingress.sbt_ing_untraced_s4
gold-nomatch u_ingress.sbt_ing_credit_group
gold-nomatch u_ingress.sbt_ing_walk_*
gold-nomatch u_ingress.sbt_ing_bq_demand_s4
gold-nomatch u_ingress.sbt_ing_barrier_lane_s4
gold-nomatch u_ingress.p_lane_walk.*
gold-nomatch u_ingress.p_demand.*
gold-nomatch u_ingress.sbt_ing_dq_items_s4
gold-nomatch u_ingress.sbt_ing_dq_demand_s4
gold-nomatch u_ingress.sbt_ing_dq_credit_group
gold-nomatch u_ingress.p_items.*
gate-nomatch u_ingress.sbt_ing_valid_s4
gate-nomatch u_ingress.sbt_ing_session_q
gate-nomatch u_ingress.sbt_ing_present_s4
gate-nomatch u_ingress.sbt_ing_untraced_s4
gate-nomatch u_ingress.sbt_ing_credit_group
gate-nomatch u_ingress.sbt_ing_walk_*
gate-nomatch u_ingress.sbt_ing_bq_demand_s4
gate-nomatch u_ingress.sbt_ing_barrier_lane_s4
gate-nomatch u_ingress.p_lane_walk.*
gate-nomatch u_ingress.p_demand.*
gate-nomatch u_ingress.sbt_ing_dq_items_s4
gate-nomatch u_ingress.sbt_ing_dq_demand_s4
gate-nomatch u_ingress.sbt_ing_dq_credit_group
gate-nomatch u_ingress.p_items.*

[collect sbt_ingress_view]
group *

[strategy sby]
use sby
depth 2
engine smtbmc yices
