#include "runtime.h"

  .section .upper_text, "ax", @progbits
  .globl high_entry
high_entry:
  mv t4, ra
  mv t0, zero
  mv t1, zero

  /* SUM OF SQUARES */
1:
  mv a1, t0
  jal high_square
  add t1, t1, a1
  addi t0, t0, 1
  bltu t0, a0, 1b

  /* The trap is taken with mepc in the upper half. */
  mv a0, t1
  li a7, SYS_COUNT_ADD
  ecall

  mv ra, t4
  ret

high_square:
  mul a1, a1, a1
  ret
