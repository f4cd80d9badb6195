#include "runtime.h"

#define CALL_COUNT 200
#define BLOCK_WORDS 16

/* KERNEL STATE, M MODE */
static uint64_t kernel_counter;
static uint64_t kernel_yields;

static uint32_t checksum(const uint32_t *words, long count)
{
  uint32_t sum = 0xffffffff;

  for (long i = 0; i < count; i++) {
    sum ^= words[i];
    sum = (sum << 5 | sum >> 27) + 0x9e3779b9;
  }
  return sum;
}

long syscall_service(long number, long arg0, long arg1, long arg2)
{
  (void)arg2;
  switch (number) {
  case SYS_COUNT_ADD:
    kernel_counter += (uint64_t)arg0;
    return (long)kernel_counter;
  case SYS_COUNT_GET:
    return (long)kernel_counter;
  case SYS_CHECKSUM:
    return (long)checksum((const uint32_t *)arg0, arg1);
  case SYS_YIELD:
    kernel_yields++;
    return 0;
  default:
    return -1;
  }
}

/* USER PROGRAM */
static uint32_t block[BLOCK_WORDS];

static void user_main(void)
{
  uint32_t seed = 0x3c6ef372;
  uint64_t expected = 0;
  long failures = 0;

  for (int call = 0; call < CALL_COUNT; call++) {
    uint32_t choice = xorshift32(&seed);

    switch (choice & 3) {
    case 0:
      expected += choice >> 24;
      if ((uint64_t)SYSCALL1(SYS_COUNT_ADD, choice >> 24) != expected)
        failures++;
      break;
    case 1:
      if ((uint64_t)SYSCALL1(SYS_COUNT_GET, 0) != expected)
        failures++;
      break;
    case 2:
      for (int i = 0; i < BLOCK_WORDS; i++)
        block[i] = xorshift32(&seed);
      if ((uint32_t)SYSCALL3(SYS_CHECKSUM, block, BLOCK_WORDS, 0) != checksum(block, BLOCK_WORDS))
        failures++;
      break;
    default:
      SYSCALL1(SYS_YIELD, 0);
      break;
    }
  }
  sys_exit(failures);
}

int main(void)
{
  enter_user(user_main, __user_stack_top);
}
