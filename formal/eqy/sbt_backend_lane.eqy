# The former and packer are removed, and former_ready becomes a free input.
[gold]
read_slang -I include --blackboxed-module sbt_former --blackboxed-module sbt_packer gold/sbt_backend.v gold/sbt_addr.v gold/sbt_jtc.v gold/sbt_former.v gold/sbt_packer.v sbt_backend_lane_view.sv --top sbt_backend_lane_view
delete t:sbt_former t:sbt_packer
connect -set u_backend.sbt_be_former_ready former_ready
prep -top sbt_backend_lane_view
memory_map
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[gate]
read_slang -I include --blackboxed-module sbt_former --blackboxed-module sbt_packer gate/sbt_backend.v gold/sbt_addr.v gold/sbt_jtc.v gold/sbt_former.v gold/sbt_packer.v sbt_backend_lane_view.sv --top sbt_backend_lane_view
delete t:sbt_former t:sbt_packer
connect -set u_backend.sbt_be_former_ready former_ready
prep -top sbt_backend_lane_view
memory_map
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[match sbt_backend_lane_view]
gold-nomatch u_backend.sbt_be_op_valid_s1
gold-nomatch u_backend.sbt_be_op_lane_*
gold-nomatch u_backend.sbt_be_lane
gold-nomatch u_backend.sbt_be_op_lookup_s1
gold-nomatch u_backend.sbt_be_op_target_s1
gold-nomatch u_backend.sbt_be_op_valid_s4
gold-nomatch u_backend.sbt_be_op_value_s4
gold-nomatch u_backend.sbt_be_op_length_s4
gold-nomatch u_backend.sbt_be_op_form_s4
gold-nomatch u_backend.u_addr.op_*
gold-nomatch u_backend.u_addr.g_op*
gold-nomatch u_backend.u_addr.trim_length.*
gold-nomatch u_backend.u_addr.source_value.*
gold-nomatch u_backend.u_addr.sbt_canonical.*
gold-nomatch u_backend.u_jtc.op_valid_s1
gold-nomatch u_backend.u_jtc.op_lookup_s1
gold-nomatch u_backend.u_jtc.op_target_s1
gold-nomatch u_backend.u_jtc.encode_hit.*
gold-nomatch u_backend.u_jtc.sbt_jtc_eq_*
gold-nomatch u_backend.u_jtc.sbt_jtc_prev_write_q
gold-nomatch u_backend.u_jtc.sbt_jtc_match*
gold-nomatch u_backend.u_jtc.sbt_jtc_*_mid
gold-nomatch u_backend.u_jtc.sbt_jtc_*_next
gold-nomatch u_backend.u_jtc.sbt_jtc_valid_s2
gold-nomatch u_backend.u_jtc.sbt_jtc_lookup_s2
gold-nomatch u_backend.u_jtc.sbt_jtc_target_s2
gold-nomatch u_backend.u_jtc.sbt_jtc_hit_s2
gold-nomatch u_backend.u_jtc.sbt_jtc_insert_s2
gold-nomatch u_backend.u_jtc.sbt_jtc_slot_s2
gold-nomatch u_backend.u_jtc.sbt_jtc_index_s2
gold-nomatch u_backend.sbt_be_skid
gold-nomatch u_backend.sbt_be_pass*
gold-nomatch addr_valid_*
gold-nomatch jtc_*
gate-nomatch u_backend.sbt_be_op_valid_s1
gate-nomatch u_backend.sbt_be_op_lane_*
gate-nomatch u_backend.sbt_be_lane
gate-nomatch u_backend.sbt_be_op_lookup_s1
gate-nomatch u_backend.sbt_be_op_target_s1
gate-nomatch u_backend.sbt_be_op_valid_s4
gate-nomatch u_backend.sbt_be_op_value_s4
gate-nomatch u_backend.sbt_be_op_length_s4
gate-nomatch u_backend.sbt_be_op_form_s4
gate-nomatch u_backend.u_addr.op_*
gate-nomatch u_backend.u_addr.g_op*
gate-nomatch u_backend.u_addr.trim_length.*
gate-nomatch u_backend.u_addr.source_value.*
gate-nomatch u_backend.u_addr.sbt_canonical.*
gate-nomatch u_backend.u_jtc.op_valid_s1
gate-nomatch u_backend.u_jtc.op_lookup_s1
gate-nomatch u_backend.u_jtc.op_target_s1
gate-nomatch u_backend.u_jtc.encode_hit.*
gate-nomatch u_backend.u_jtc.sbt_jtc_eq_*
gate-nomatch u_backend.u_jtc.sbt_jtc_prev_write_q
gate-nomatch u_backend.u_jtc.sbt_jtc_match*
gate-nomatch u_backend.u_jtc.sbt_jtc_*_mid
gate-nomatch u_backend.u_jtc.sbt_jtc_*_next
gate-nomatch u_backend.u_jtc.sbt_jtc_valid_s2
gate-nomatch u_backend.u_jtc.sbt_jtc_lookup_s2
gate-nomatch u_backend.u_jtc.sbt_jtc_target_s2
gate-nomatch u_backend.u_jtc.sbt_jtc_hit_s2
gate-nomatch u_backend.u_jtc.sbt_jtc_insert_s2
gate-nomatch u_backend.u_jtc.sbt_jtc_slot_s2
gate-nomatch u_backend.u_jtc.sbt_jtc_index_s2
gate-nomatch u_backend.sbt_be_skid
gate-nomatch u_backend.sbt_be_pass*
gate-nomatch addr_valid_*
gate-nomatch jtc_*

# Each register is compared with the valid bits it is read under, so the
# lanes and trim registers form one partition and the cache another.
[collect sbt_backend_lane_view]
join *
group view_addr_*,view_lane,view_skid_lane
group view_jtc_*,u_backend.u_jtc.sbt_jtc_valid_q,u_backend.u_jtc.sbt_jtc_ptr_q,u_backend.u_jtc.sbt_jtc_prev_index_q,u_backend.u_jtc.op_hit_s3,u_backend.u_jtc.op_index_s3,u_backend.u_jtc.sbt_jtc_entry_q*

[strategy sat]
use sat
depth 2
timeout 60

[strategy sby]
use sby
depth 2
engine smtbmc yices

# The cache partition is closed only by PDR, which starts from the state
# after the reset cycle. k-induction fails there from states with undefined
# bits in the cache's write history.
[strategy pdr]
use sby
engine abc pdr
timeout 1200
