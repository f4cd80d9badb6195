#include "runtime.h"

#define ELEMENT_COUNT 300

static int32_t values[ELEMENT_COUNT];
static int32_t scratch[ELEMENT_COUNT];

static void merge_sort(int32_t *base, int32_t *temp, int count)
{
  int half = count / 2;
  int left = 0;
  int right = half;
  int out = 0;

  if (count < 2)
    return;

  merge_sort(base, temp, half);
  merge_sort(base + half, temp + half, count - half);

  /* MERGE HALVES */
  while (left < half && right < count) {
    if (base[right] < base[left])
      temp[out++] = base[right++];
    else
      temp[out++] = base[left++];
  }
  while (left < half)
    temp[out++] = base[left++];
  while (right < count)
    temp[out++] = base[right++];

  for (int i = 0; i < count; i++)
    base[i] = temp[i];
}

int main(void)
{
  uint32_t seed = 0x9e3779b9;
  uint64_t sum_before = 0;
  uint64_t sum_after = 0;

  for (int i = 0; i < ELEMENT_COUNT; i++) {
    values[i] = (int32_t)xorshift32(&seed);
    sum_before += (uint32_t)values[i];
  }

  merge_sort(values, scratch, ELEMENT_COUNT);

  /* CHECK ORDER AND CONTENT */
  for (int i = 0; i < ELEMENT_COUNT; i++) {
    if (i > 0 && values[i - 1] > values[i])
      return 1;
    sum_after += (uint32_t)values[i];
  }
  return sum_before != sum_after;
}
