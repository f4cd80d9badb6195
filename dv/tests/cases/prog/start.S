#define MSTATUS_MPP 0x1800
#define MSTATUS_FS  0x2000
#define PMP_NAPOT_RWX 0x1f
#define FRAME_SIZE (32 * 8)

  .section .text.init, "ax", @progbits
  .globl _start
_start:
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __machine_stack_top

  /* TRAP SETUP */
  la t0, trap_vector
  csrw mtvec, t0
  la t0, __trap_stack_top
  csrw mscratch, t0
  li t0, MSTATUS_FS
  csrs mstatus, t0

  /* Open all of memory to U mode, which has no access while PMP is empty. */
  li t0, -1
  csrw pmpaddr0, t0
  li t0, PMP_NAPOT_RWX
  csrw pmpcfg0, t0

  /* CLEAR BSS */
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  call main

  /* EXIT */
  .globl halt
halt:
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)

  /* The commit log is cut at this loop, which spins until Spike polls tohost. */
  .globl halt_loop
halt_loop:
  j halt_loop

  /* ENTER U MODE */
  .globl enter_user
enter_user:
  csrw mepc, a0
  li t0, MSTATUS_MPP
  csrc mstatus, t0
  mv sp, a1
  mret

  /* TRAP ENTRY */
  .align 2
trap_vector:
  csrrw sp, mscratch, sp
  addi sp, sp, -FRAME_SIZE
  sd ra, 1*8(sp)
  sd t0, 5*8(sp)
  sd t1, 6*8(sp)
  sd t2, 7*8(sp)
  sd a0, 10*8(sp)
  sd a1, 11*8(sp)
  sd a2, 12*8(sp)
  sd a3, 13*8(sp)
  sd a4, 14*8(sp)
  sd a5, 15*8(sp)
  sd a6, 16*8(sp)
  sd a7, 17*8(sp)
  sd t3, 28*8(sp)
  sd t4, 29*8(sp)
  sd t5, 30*8(sp)
  sd t6, 31*8(sp)

  mv a0, sp
  call trap_handler
  csrw mepc, a0

  /* TRAP RETURN */
  ld ra, 1*8(sp)
  ld t0, 5*8(sp)
  ld t1, 6*8(sp)
  ld t2, 7*8(sp)
  ld a0, 10*8(sp)
  ld a1, 11*8(sp)
  ld a2, 12*8(sp)
  ld a3, 13*8(sp)
  ld a4, 14*8(sp)
  ld a5, 15*8(sp)
  ld a6, 16*8(sp)
  ld a7, 17*8(sp)
  ld t3, 28*8(sp)
  ld t4, 29*8(sp)
  ld t5, 30*8(sp)
  ld t6, 31*8(sp)
  addi sp, sp, FRAME_SIZE
  csrrw sp, mscratch, sp
  mret

  /* HTIF MAILBOX */
  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
