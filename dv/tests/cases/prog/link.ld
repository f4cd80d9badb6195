OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = 0x80000000;

  .text : {
    *(.text.init)
    *(.text .text.*)
  }

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }

  . = ALIGN(4096);
  .data : {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }

  .tohost : ALIGN(64) {
    *(.tohost)
  }

  .bss (NOLOAD) : ALIGN(16) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(16);
    __bss_end = .;
  }

  /* Stacks are left out of the zeroing loop to keep the start-up short. */
  .stack (NOLOAD) : ALIGN(4096) {
    . += 8192;
    __machine_stack_top = .;
    . += 2048;
    __trap_stack_top = .;
    . += 8192;
    __user_stack_top = .;
  }

  . = ALIGN(4096);
  __high_text_load = .;

  /* Code run from the upper canonical half under Sv39. It is linked at its
     virtual address and loaded on the page after the stacks. */
  .upper_text 0xFFFFFFFFC0000000 : AT(__high_text_load) {
    *(.upper_text)
  }
}
