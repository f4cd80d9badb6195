[options]
mode prove
depth 1
timeout 300

[engines]
smtbmc yices

[script]
read_slang -I include --empty-blackboxes sbt_enc_back_stubs.v sbt_enc_back.v sbt_enc_back_gate.v sbt_enc_back_m074_miter.sv --top sbt_enc_back_m074_miter
hierarchy -top sbt_enc_back_m074_miter
proc
flatten
delete t:sbt_evq t:sbt_bq t:sbt_backend
connect -set u_gold.sbt_eb_evq_valid evq_valid
connect -set u_gold.sbt_eb_evq_entry evq_entry
connect -set u_gold.evq_take evq_take
connect -set u_gold.sbt_eb_evq_empty evq_empty
connect -set u_gold.sbt_eb_bq_valid bq_valid
connect -set u_gold.sbt_eb_bq_payload bq_payload
connect -set u_gold.bq_take bq_take
connect -set u_gold.sbt_eb_bq_empty bq_empty
connect -set u_gold.sbt_eb_evq_pop evq_pop
connect -set u_gold.sbt_eb_bq_pop bq_pop
connect -set u_gold.fifo_wr_valid fifo_wr_valid
connect -set u_gold.fifo_wr_data fifo_wr_data
connect -set u_gold.fifo_wr_entry fifo_wr_entry
connect -set u_gold.sbt_eb_be_idle be_idle
connect -set u_gate.sbt_eb_evq_valid evq_valid
connect -set u_gate.sbt_eb_evq_entry evq_entry
connect -set u_gate.evq_take evq_take
connect -set u_gate.sbt_eb_evq_empty evq_empty
connect -set u_gate.sbt_eb_bq_valid bq_valid
connect -set u_gate.sbt_eb_bq_payload bq_payload
connect -set u_gate.bq_take bq_take
connect -set u_gate.sbt_eb_bq_empty bq_empty
connect -set u_gate.sbt_eb_evq_pop evq_pop
connect -set u_gate.sbt_eb_bq_pop bq_pop
connect -set u_gate.fifo_wr_valid fifo_wr_valid
connect -set u_gate.fifo_wr_data fifo_wr_data
connect -set u_gate.fifo_wr_entry fifo_wr_entry
connect -set u_gate.sbt_eb_be_idle be_idle
prep -top sbt_enc_back_m074_miter

[files]
include include
sbt_enc_back.v gold/sbt_enc_back.v
sbt_enc_back_gate.v gate/sbt_enc_back_gate.v
sbt_enc_back_stubs.v sbt_enc_back_stubs.v
sbt_enc_back_m074_miter.sv sbt_enc_back_m074_miter.sv
