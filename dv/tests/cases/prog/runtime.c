#include "runtime.h"

/* Programs without system calls keep this default. */
__attribute__((weak)) long syscall_service(long number, long arg0, long arg1, long arg2)
{
  (void)number;
  (void)arg0;
  (void)arg1;
  (void)arg2;
  return -1;
}

uint64_t trap_handler(struct trap_frame *frame)
{
  uint64_t cause = csr_read(mcause);
  uint64_t epc = csr_read(mepc);

  if (cause != CAUSE_USER_ECALL)
    halt(0x40 | (int)(cause & 0x3f));

  if (frame->x[17] == SYS_EXIT)
    halt((int)frame->x[10]);

  frame->x[10] = syscall_service(frame->x[17], frame->x[10], frame->x[11], frame->x[12]);
  return epc + 4;
}

/* LIBRARY ROUTINES */
void *memset(void *dest, int value, size_t size)
{
  unsigned char *out = dest;

  while (size--)
    *out++ = (unsigned char)value;
  return dest;
}

void *memcpy(void *dest, const void *src, size_t size)
{
  unsigned char *out = dest;
  const unsigned char *in = src;

  while (size--)
    *out++ = *in++;
  return dest;
}
