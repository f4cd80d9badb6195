#ifndef RUNTIME_H
#define RUNTIME_H

/* SYSCALL NUMBERS */
#define SYS_EXIT      0
#define SYS_WRITE     1
#define SYS_COUNT_ADD 2
#define SYS_COUNT_GET 3
#define SYS_CHECKSUM  4
#define SYS_YIELD     5

#define CAUSE_USER_ECALL 8

#ifndef __ASSEMBLER__

#include <stddef.h>
#include <stdint.h>

struct trap_frame {
  uint64_t x[32];
};

/* RUNTIME ENTRY POINTS */
void halt(int code) __attribute__((noreturn));
void enter_user(void (*entry)(void), void *stack_top) __attribute__((noreturn));
long syscall_service(long number, long arg0, long arg1, long arg2);

extern char __user_stack_top[];

void *memset(void *dest, int value, size_t size);
void *memcpy(void *dest, const void *src, size_t size);

/* CSR ACCESS */
#define csr_read(name) ({ uint64_t value_; \
  __asm__ volatile("csrr %0, " #name : "=r"(value_)); value_; })
#define csr_write(name, value) \
  __asm__ volatile("csrw " #name ", %0" : : "r"((uint64_t)(value)) : "memory")

/*
 * The number is loaded inside the same asm statement as the ecall, so the
 * instruction retired before every ecall is a sequential one and the trap
 * epc follows from the previous commit-log line.
 */
#define SYSCALL3(number, arg0, arg1, arg2) ({ \
  register long a0_ __asm__("a0") = (long)(arg0); \
  register long a1_ __asm__("a1") = (long)(arg1); \
  register long a2_ __asm__("a2") = (long)(arg2); \
  register long a7_ __asm__("a7"); \
  __asm__ volatile("li a7, %4\n\tecall" \
                   : "+r"(a0_), "=r"(a7_) \
                   : "r"(a1_), "r"(a2_), "i"(number) \
                   : "memory"); \
  a0_; })

#define SYSCALL1(number, arg0) SYSCALL3(number, arg0, 0, 0)

static inline void __attribute__((noreturn)) sys_exit(long code)
{
  SYSCALL1(SYS_EXIT, code);
  __builtin_unreachable();
}

/* PSEUDO-RANDOM NUMBERS */
static inline uint32_t xorshift32(uint32_t *state)
{
  uint32_t x = *state;

  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

#endif
#endif
