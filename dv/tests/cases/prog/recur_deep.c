#include "runtime.h"

#define DEPTH 48
#define PASSES 6

/* The volatile depth keeps the recursion out of the compiler's reach. */
static volatile int recursion_depth = DEPTH;

/*
 * Deeper than the 32-entry return stack, so the oldest entries are
 * overwritten. Three call sites give the stack a return address pattern of
 * period three, so a stack read from the wrong entry shows.
 */
static uint64_t __attribute__((noinline)) descend(int level, uint64_t salt);

static uint64_t __attribute__((noinline)) descend_a(int level, uint64_t salt)
{
  return descend(level - 1, salt * 3u + (uint64_t)level) ^ (uint64_t)level;
}

static uint64_t __attribute__((noinline)) descend_b(int level, uint64_t salt)
{
  return descend(level - 1, salt * 3u + (uint64_t)level) ^ (uint64_t)level;
}

static uint64_t __attribute__((noinline)) descend(int level, uint64_t salt)
{
  if (level == 0)
    return salt;
  if (level % 3 == 1)
    return descend_a(level, salt);
  if (level % 3 == 2)
    return descend_b(level, salt);
  return descend(level - 1, salt * 3u + (uint64_t)level) ^ (uint64_t)level;
}

int main(void)
{
  uint64_t total = 0;
  uint64_t expected = 0;

  for (int pass = 0; pass < PASSES; pass++) {
    uint64_t value = (uint64_t)pass;

    for (int level = DEPTH; level >= 1; level--)
      value = value * 3u + (uint64_t)level;
    for (int level = 1; level <= DEPTH; level++)
      value ^= (uint64_t)level;
    expected += value;
    total += descend(recursion_depth, (uint64_t)pass);
  }
  return total != expected;
}
