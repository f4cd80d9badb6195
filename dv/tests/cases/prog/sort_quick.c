#include "runtime.h"

#define ELEMENT_COUNT 450

static int32_t values[ELEMENT_COUNT];

static void quicksort(int32_t *base, int low, int high)
{
  while (low < high) {
    int32_t pivot = base[low + (high - low) / 2];
    int left = low;
    int right = high;

    /* HOARE PARTITION */
    while (left <= right) {
      while (base[left] < pivot)
        left++;
      while (base[right] > pivot)
        right--;
      if (left <= right) {
        int32_t swap = base[left];

        base[left++] = base[right];
        base[right--] = swap;
      }
    }

    /* RECURSE ON SMALLER SIDE */
    if (right - low < high - left) {
      quicksort(base, low, right);
      low = left;
    } else {
      quicksort(base, left, high);
      high = right;
    }
  }
}

int main(void)
{
  uint32_t seed = 0x2545f491;
  uint64_t sum_before = 0;
  uint64_t sum_after = 0;

  for (int i = 0; i < ELEMENT_COUNT; i++) {
    values[i] = (int32_t)(xorshift32(&seed) >> 8) - 0x400000;
    sum_before += (uint32_t)values[i];
  }

  quicksort(values, 0, ELEMENT_COUNT - 1);

  /* CHECK ORDER AND CONTENT */
  for (int i = 0; i < ELEMENT_COUNT; i++) {
    if (i > 0 && values[i - 1] > values[i])
      return 1;
    sum_after += (uint32_t)values[i];
  }
  return sum_before != sum_after;
}
