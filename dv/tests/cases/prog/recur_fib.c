#include "runtime.h"

#define FIB_ARGUMENT 16

/* The volatile argument stops gcc from evaluating the calls at compile time. */
static volatile int fib_argument = FIB_ARGUMENT;

static uint64_t __attribute__((noinline)) fib(int n)
{
  if (n < 2)
    return (uint64_t)n;
  return fib(n - 1) + fib(n - 2);
}

int main(void)
{
  uint64_t previous = 0;
  uint64_t current = 1;

  for (int i = 1; i < FIB_ARGUMENT; i++) {
    uint64_t next = previous + current;

    previous = current;
    current = next;
  }
  return fib(fib_argument) != current;
}
