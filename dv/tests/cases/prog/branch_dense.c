#include "runtime.h"

#define ROUND_COUNT 4600

/*
 * Each round tests the 32 bits of a pseudo-random word with one conditional
 * branch a bit, so nearly every third retired instruction is a branch. The
 * branches are written in asm because gcc turns the same test in C into a
 * branch-free count.
 */
static uint32_t __attribute__((noinline)) count_bits_branching(uint32_t word)
{
  uint64_t shifted = (uint64_t)word << 32;
  uint32_t count = 0;

  __asm__ volatile(
      ".rept 32\n\t"
      "bgez %[shifted], 1f\n\t"
      "addiw %[count], %[count], 1\n"
      "1:\n\t"
      "slli %[shifted], %[shifted], 1\n\t"
      ".endr"
      : [shifted] "+r"(shifted), [count] "+r"(count));
  return count;
}

static uint32_t count_bits(uint32_t word)
{
  word = word - ((word >> 1) & 0x55555555u);
  word = (word & 0x33333333u) + ((word >> 2) & 0x33333333u);
  word = (word + (word >> 4)) & 0x0f0f0f0fu;
  return (word * 0x01010101u) >> 24;
}

int main(void)
{
  uint32_t seed = 0x9e3779b9;
  uint64_t branched = 0;
  uint64_t expected = 0;

  for (int round = 0; round < ROUND_COUNT; round++) {
    uint32_t word = xorshift32(&seed);

    branched += count_bits_branching(word);
    expected += count_bits(word);
  }
  return branched != expected;
}
