[tasks]
cache
backend

[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
cache:
read_slang sbt_jtc.v sbt_jtc_lookup_miter.sv --top sbt_jtc_lookup_miter
prep -top sbt_jtc_lookup_miter
--
backend:
read_slang --blackboxed-module sbt_jtc --blackboxed-module sbt_packer sbt_backend.v sbt_backend_gate.v sbt_trim.v sbt_addr.v sbt_jtc.v sbt_former.v sbt_packer.v sbt_backend_m040_miter.sv --top sbt_backend_m040_miter
hierarchy -top sbt_backend_m040_miter
proc
flatten
delete t:sbt_jtc t:sbt_packer
connect -set u_gold.sbt_be_op_hit_s3 jtc_op_hit_s3
connect -set u_gold.sbt_be_op_index_s3 jtc_op_index_s3
connect -set u_gold.sbt_be_beat_ready packer_beat_ready
connect -set u_gold.sbt_be_packer_idle packer_idle
connect -set u_gate.sbt_be_op_hit_s3 jtc_op_hit_s3
connect -set u_gate.sbt_be_op_index_s3 jtc_op_index_s3
connect -set u_gate.sbt_be_beat_ready packer_beat_ready
connect -set u_gate.sbt_be_packer_idle packer_idle
prep -top sbt_backend_m040_miter
--

[files]
gold/sbt_backend.v
gate/sbt_backend_gate.v
gold/sbt_trim.v
gold/sbt_addr.v
gold/sbt_jtc.v
gold/sbt_former.v
gold/sbt_packer.v
include/sbt_defs.vh
include/sbt_regs.vh
include/sbt_be_defs.vh
include/sbt_canonical.vh
sbt_jtc_lookup_miter.sv
sbt_backend_m040_miter.sv
