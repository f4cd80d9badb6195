[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -I include --empty-blackboxes sbt_enc_back_stubs.v sbt_enc_m07_sync.v sbt_reset_sync.v sbt_reset_bridge.v sbt_ram_2c.v sbt_enc_m07_ram.v sbt_enc_fifo.v sbt_enc_back.v sbt_enc_back_gate.v sbt_enc_back_m074_miter.sv --top sbt_enc_back_m074_miter
hierarchy -top sbt_enc_back_m074_miter
proc
flatten

# REMOVED UNITS
# The queues and the back end see the same inputs in both copies, so both
# copies take their outputs from the same miter inputs.
delete t:sbt_evq t:sbt_bq t:sbt_backend
connect -set u_gold_back.sbt_eb_evq_valid evq_valid
connect -set u_gold_back.sbt_eb_evq_entry evq_entry
connect -set u_gold_back.evq_take evq_take
connect -set u_gold_back.sbt_eb_evq_empty evq_empty
connect -set u_gold_back.sbt_eb_bq_valid bq_valid
connect -set u_gold_back.sbt_eb_bq_payload bq_payload
connect -set u_gold_back.bq_take bq_take
connect -set u_gold_back.sbt_eb_bq_empty bq_empty
connect -set u_gold_back.sbt_eb_evq_pop evq_pop
connect -set u_gold_back.sbt_eb_bq_pop bq_pop
connect -set u_gold_back.fifo_wr_valid fifo_wr_valid
connect -set u_gold_back.fifo_wr_data fifo_wr_data
connect -set u_gold_back.fifo_wr_entry fifo_wr_entry
connect -set u_gold_back.sbt_eb_be_idle be_idle
connect -set u_gate_back.sbt_eb_evq_valid evq_valid
connect -set u_gate_back.sbt_eb_evq_entry evq_entry
connect -set u_gate_back.evq_take evq_take
connect -set u_gate_back.sbt_eb_evq_empty evq_empty
connect -set u_gate_back.sbt_eb_bq_valid bq_valid
connect -set u_gate_back.sbt_eb_bq_payload bq_payload
connect -set u_gate_back.bq_take bq_take
connect -set u_gate_back.sbt_eb_bq_empty bq_empty
connect -set u_gate_back.sbt_eb_evq_pop evq_pop
connect -set u_gate_back.sbt_eb_bq_pop bq_pop
connect -set u_gate_back.fifo_wr_valid fifo_wr_valid
connect -set u_gate_back.fifo_wr_data fifo_wr_data
connect -set u_gate_back.fifo_wr_entry fifo_wr_entry
connect -set u_gate_back.sbt_eb_be_idle be_idle

# CLOCKS AS LOAD ENABLES
# Any flop left in another form would ignore its clock, so none may remain.
dffunmap
techmap -map sbt_clock_enable_map.v t:$dff t:$adff t:$aldff
simplemap t:$ff
select -assert-none t:$dff t:$dffe t:$adff t:$adffe t:$aldff t:$aldffe t:$sdff t:$sdffe t:$sdffce t:$dffsr t:$dffsre t:$dlatch t:$adlatch t:$dlatchsr t:$sr
select -assert-none t:sbt_evq t:sbt_bq t:sbt_backend
prep -top sbt_enc_back_m074_miter

[files]
include include
gold/sbt_enc_back.v
gate/sbt_enc_back_gate.v
sbt_enc_back_stubs.v
sbt_enc_back_m074_miter.sv
sbt_enc_m07_ram.v
sbt_clock_enable_map.v
sbt_enc_m07_sync.v
sbt_reset_sync.v
sbt_reset_bridge.v
sbt_ram_2c.v
sbt_enc_fifo.v
