[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang -I include --blackboxed-module fakeregfile_64x64 fakeregfile_64x64.v sbt_ram_rf.v sbt_dq.v sbt_dcmp.v sbt_trim.v sbt_enc_data.v sbt_enc_data_gate.v sbt_enc_data_m104_miter.sv --top sbt_enc_data_m104_miter
hierarchy -top sbt_enc_data_m104_miter
proc
flatten

# SHARED READ DATA
# The macros of both copies are removed. Gold's read data is left free and
# drives the gate's as well.
delete t:fakeregfile_64x64
connect -set u_gate.u_dq.g_bank[0].g_word[0].u_ram.rd_data u_gold.u_dq.g_bank[0].g_word[0].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[0].g_word[1].u_ram.rd_data u_gold.u_dq.g_bank[0].g_word[1].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[1].g_word[0].u_ram.rd_data u_gold.u_dq.g_bank[1].g_word[0].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[1].g_word[1].u_ram.rd_data u_gold.u_dq.g_bank[1].g_word[1].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[2].g_word[0].u_ram.rd_data u_gold.u_dq.g_bank[2].g_word[0].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[2].g_word[1].u_ram.rd_data u_gold.u_dq.g_bank[2].g_word[1].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[3].g_word[0].u_ram.rd_data u_gold.u_dq.g_bank[3].g_word[0].u_ram.rd_data
connect -set u_gate.u_dq.g_bank[3].g_word[1].u_ram.rd_data u_gold.u_dq.g_bank[3].g_word[1].u_ram.rd_data
connect -set u_gate.u_dcmp.g_payload[0].u_ram.rd_data u_gold.u_dcmp.g_payload[0].u_ram.rd_data
connect -set u_gate.u_dcmp.g_payload[1].u_ram.rd_data u_gold.u_dcmp.g_payload[1].u_ram.rd_data
connect -set u_gate.u_dcmp.g_payload[2].u_ram.rd_data u_gold.u_dcmp.g_payload[2].u_ram.rd_data
connect -set u_gate.u_dcmp.g_payload[3].u_ram.rd_data u_gold.u_dcmp.g_payload[3].u_ram.rd_data
select -assert-none t:fakeregfile_64x64

# The compressor's tables and read-set buffer become flops, which halves
# the induction time.
memory_map
prep -top sbt_enc_data_m104_miter

[files]
include include
gold/sbt_enc_data.v
gate/sbt_enc_data_gate.v
sbt_dq.v
sbt_dcmp.v
sbt_trim.v
sbt_ram_rf.v
fakeregfile_64x64.v
sbt_enc_data_m104_miter.sv
