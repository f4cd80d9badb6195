[gold]
read_slang -I include -G NUM_HARTS=2 -G BUF_BYTES=16384 gold/sbt_regs.v --top sbt_regs
prep -top sbt_regs

[gate]
read_slang -I include -G NUM_HARTS=2 -G BUF_BYTES=16384 gate/sbt_regs.v --top sbt_regs
prep -top sbt_regs

[match sbt_regs]
gold-nomatch sbt_reg_hart_done_all*
gate-nomatch sbt_reg_hart_done_all*
gold-nomatch sbt_reg_hart_lock*
gate-nomatch sbt_reg_hart_lock*
gold-nomatch sbt_reg_is_hart_cfg
gate-nomatch sbt_reg_is_hart_cfg
gold-nomatch sbt_reg_is_hart_dcfg
gate-nomatch sbt_reg_is_hart_dcfg
gold-nomatch sbt_reg_is_cmp
gate-nomatch sbt_reg_is_cmp
gold-nomatch sbt_reg_hart_present
gate-nomatch sbt_reg_hart_present
gold-nomatch sbt_reg_locked
gate-nomatch sbt_reg_locked
gold-nomatch sbt_reg_hart
gate-nomatch sbt_reg_hart
gold-nomatch sbt_reg_cmp_hart
gate-nomatch sbt_reg_cmp_hart

[strategy sat]
use sat
depth 5
