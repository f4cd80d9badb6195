[tasks]
queues
back

[options]
mode prove
queues: depth 1
back: depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
queues: read_slang -I include --blackboxed-module sbt_ram_rf --blackboxed-module fakeregfile_64x64 fakeregfile_64x64.v sbt_ram_rf.v sbt_evq.v sbt_bq.v sbt_enc_back_m075_queues.sv --top sbt_enc_back_m075_queues
queues: prep -top sbt_enc_back_m075_queues
back: read_slang -I include --blackboxed-module sbt_evq --blackboxed-module sbt_bq --blackboxed-module sbt_ram_rf --blackboxed-module fakeregfile_64x64 fakeregfile_64x64.v sbt_ram_rf.v sbt_evq.v sbt_bq.v sbt_enc_back.v sbt_enc_back_gate.v sbt_backend.v sbt_trim.v sbt_addr.v sbt_jtc.v sbt_former.v sbt_packer.v sbt_enc_back_m075_miter.sv --top sbt_enc_back_m075_miter
back: hierarchy -top sbt_enc_back_m075_miter
back: proc
back: flatten

# REMOVED QUEUES
# The queues see the same inputs in both copies, because the pops are
# compared, so both copies take their outputs from the same miter inputs.
back: delete t:sbt_evq t:sbt_bq
back: connect -set u_gold.sbt_eb_evq_valid evq_valid
back: connect -set u_gold.sbt_eb_evq_entry evq_entry
back: connect -set u_gold.evq_take evq_take
back: connect -set u_gold.sbt_eb_evq_empty evq_empty
back: connect -set u_gold.sbt_eb_bq_valid bq_valid
back: connect -set u_gold.sbt_eb_bq_payload bq_payload
back: connect -set u_gold.bq_take bq_take
back: connect -set u_gold.sbt_eb_bq_empty bq_empty
back: connect -set u_gate.sbt_eb_evq_valid evq_valid
back: connect -set u_gate.sbt_eb_evq_entry evq_entry
back: connect -set u_gate.evq_take evq_take
back: connect -set u_gate.sbt_eb_evq_empty evq_empty
back: connect -set u_gate.sbt_eb_bq_valid bq_valid
back: connect -set u_gate.sbt_eb_bq_payload bq_payload
back: connect -set u_gate.bq_take bq_take
back: connect -set u_gate.sbt_eb_bq_empty bq_empty
back: select -assert-none t:sbt_evq t:sbt_bq
back: prep -top sbt_enc_back_m075_miter

[files]
include include
gold/sbt_enc_back.v
gate/sbt_enc_back_gate.v
sbt_evq.v
sbt_bq.v
sbt_ram_rf.v
fakeregfile_64x64.v
sbt_backend.v
sbt_trim.v
sbt_addr.v
sbt_jtc.v
sbt_former.v
sbt_packer.v
sbt_enc_back_m075_miter.sv
sbt_enc_back_m075_queues.sv
