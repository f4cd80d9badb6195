[tasks]
take
stream
order
progress
cover

[options]
take: mode prove
stream: mode bmc
stream: depth 10
order: mode bmc
order: depth 12
progress: mode bmc
progress: depth 18
cover: mode cover
cover: depth 13
timeout 300
# Traces are made by simulating each witness, because the solver's
# witness does not name the former's mapped arrays.
vcd_sim on

[engines]
take: abc pdr
stream: abc bmc3
order: abc bmc3
progress: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
take: read_slang -D FORMER_TAKE sbt_former.v sbt_former_formal.sv --top sbt_former_formal
stream: read_slang -D FORMER_STREAM sbt_former.v sbt_former_formal.sv --top sbt_former_formal
order: read_slang -D FORMER_ORDER sbt_former.v sbt_former_formal.sv --top sbt_former_formal
progress: read_slang -D FORMER_PROGRESS sbt_former.v sbt_former_formal.sv --top sbt_former_formal
cover: read_slang -D FORMER_COVER sbt_former.v sbt_former_formal.sv --top sbt_former_formal
prep -top sbt_former_formal
# The former's arrays read out of range become free values, because the
# AIGER writer takes no undefined bits.
~cover: memory_map -formal
~cover: techmap
~cover: opt -fast
~cover: setundef -anyseq

[files]
../../rtl/include/sbt_defs.vh
../../rtl/include/sbt_be_defs.vh
../../rtl/encoder/sbt_former.v
sbt_former_formal.sv
