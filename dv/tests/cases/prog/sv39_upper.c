#include "runtime.h"

#define PAGE_SHIFT 12
#define PTE_V 0x001
#define PTE_R 0x002
#define PTE_W 0x004
#define PTE_X 0x008
#define PTE_U 0x010
#define PTE_A 0x040
#define PTE_D 0x080
#define SATP_MODE_SV39 (8ull << 60)
#define SQUARE_COUNT 12

extern char __high_text_load[];
uint64_t high_entry(uint64_t count);

static uint64_t root_table[512] __attribute__((aligned(4096)));
static uint64_t middle_table[512] __attribute__((aligned(4096)));
static uint64_t leaf_table[512] __attribute__((aligned(4096)));

/* The call goes through a variable because the upper half is out of auipc range. */
static uint64_t (*volatile high_call)(uint64_t) = high_entry;

/* KERNEL STATE, M MODE */
static uint64_t kernel_counter;

long syscall_service(long number, long arg0, long arg1, long arg2)
{
  (void)arg1;
  (void)arg2;
  if (number != SYS_COUNT_ADD)
    return -1;
  kernel_counter += (uint64_t)arg0;
  return (long)kernel_counter;
}

static uint64_t table_pte(const void *table)
{
  return ((uint64_t)(uintptr_t)table >> PAGE_SHIFT) << 10 | PTE_V;
}

/* USER PROGRAM */
static void user_main(void)
{
  uint64_t expected = 0;
  uint64_t result;
  uint64_t code_word;

  for (uint64_t i = 0; i < SQUARE_COUNT; i++)
    expected += i * i;

  result = high_call(SQUARE_COUNT);

  /* A load from the upper half, for data trace. The page holds code. */
  code_word = *(const volatile uint64_t *)(uintptr_t)high_call;
  sys_exit(result != expected || code_word == 0);
}

int main(void)
{
  /* Identity-map the 1 GiB at 0x80000000 for U mode. */
  root_table[2] = (0x80000000ull >> PAGE_SHIFT) << 10 |
                  PTE_V | PTE_R | PTE_W | PTE_X | PTE_U | PTE_A | PTE_D;

  /* Map 0xFFFFFFFFC0000000 to the page that holds the upper-half code. */
  root_table[511] = table_pte(middle_table);
  middle_table[0] = table_pte(leaf_table);
  leaf_table[0] = ((uint64_t)(uintptr_t)__high_text_load >> PAGE_SHIFT) << 10 |
                  PTE_V | PTE_R | PTE_X | PTE_U | PTE_A;

  csr_write(satp, SATP_MODE_SV39 | (uint64_t)(uintptr_t)root_table >> PAGE_SHIFT);
  __asm__ volatile("sfence.vma" : : : "memory");

  enter_user(user_main, __user_stack_top);
}
