# The former and packer are removed, and former_ready becomes a free input.
[gold]
read_slang -I include --blackboxed-module sbt_former --blackboxed-module sbt_packer gold/sbt_backend.v gold/sbt_addr.v gold/sbt_jtc.v gold/sbt_former.v gold/sbt_packer.v sbt_backend_pass_view.sv --top sbt_backend_pass_view
delete t:sbt_former t:sbt_packer
connect -set u_backend.sbt_be_former_ready former_ready
prep -top sbt_backend_pass_view
memory_map
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

[gate]
read_slang -I include --blackboxed-module sbt_former --blackboxed-module sbt_packer gate/sbt_backend.v gold/sbt_addr.v gold/sbt_jtc.v gold/sbt_former.v gold/sbt_packer.v sbt_backend_pass_view.sv --top sbt_backend_pass_view
delete t:sbt_former t:sbt_packer
connect -set u_backend.sbt_be_former_ready former_ready
prep -top sbt_backend_pass_view
memory_map
sim -clock clk_core -resetn rst_core_n -rstlen 1 -n 1 -w

# The last flags and the skid slot differ from reset on while no valid pass
# holds them, so they are compared only under their valid bits. eqy cuts the
# design at every matched register, so the valid bits stay unmatched too, and
# one partition holds the whole back end with these registers inside it.
[match sbt_backend_pass_view]
gold-nomatch u_backend.sbt_be_valid_s2
gold-nomatch u_backend.sbt_be_valid_s3
gold-nomatch u_backend.sbt_be_valid_s4
gold-nomatch u_backend.sbt_be_skid_valid
gold-nomatch u_backend.sbt_be_last_s2
gold-nomatch u_backend.sbt_be_last_s3
gold-nomatch u_backend.sbt_be_last_s4
gold-nomatch u_backend.sbt_be_skid
gold-nomatch u_backend.sbt_be_pass*
gold-nomatch u_backend.sbt_be_advance
gate-nomatch u_backend.sbt_be_valid_s2
gate-nomatch u_backend.sbt_be_valid_s3
gate-nomatch u_backend.sbt_be_valid_s4
gate-nomatch u_backend.sbt_be_skid_valid
gate-nomatch u_backend.sbt_be_last_s2
gate-nomatch u_backend.sbt_be_last_s3
gate-nomatch u_backend.sbt_be_last_s4
gate-nomatch u_backend.sbt_be_skid
gate-nomatch u_backend.sbt_be_pass*
gate-nomatch u_backend.sbt_be_advance

[collect sbt_backend_pass_view]
group *

[strategy sby]
use sby
depth 2
engine smtbmc yices
