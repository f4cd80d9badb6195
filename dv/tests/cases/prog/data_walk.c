#include "runtime.h"

#define NODES        1024
#define CHASE_ROUNDS 20
#define WALK_NODES   48
#define STRIDE_WORDS 3
#define STRIDE_ITEMS 300
#define MIX_FACTOR   389

struct node {
  struct node *next;
  uint64_t value;
};

static struct node nodes[NODES];
static uint64_t table[STRIDE_WORDS * STRIDE_ITEMS];

/* LIST SETUP */
static struct node *build_list(void)
{
  for (int i = 0; i < NODES; i++) {
    int here = (i * MIX_FACTOR) % NODES;
    int next = ((i + 1) * MIX_FACTOR) % NODES;

    nodes[here].value = (uint64_t)i * 7 + 1;
    nodes[here].next = (i + 1 < NODES) ? &nodes[next] : 0;
  }
  return &nodes[0];
}

/* Called twice, so a range filter around it opens and closes twice. */
static uint64_t __attribute__((noipa)) walk_sum(const struct node *head, int count)
{
  uint64_t sum = 0;

  for (int i = 0; i < count && head; i++) {
    sum += head->value;
    head = head->next;
  }
  return sum;
}

static uint64_t __attribute__((noinline)) stride_sum(void)
{
  uint64_t sum = 0;

  for (int i = 0; i < STRIDE_ITEMS; i++)
    sum += table[i * STRIDE_WORDS];
  return sum;
}

/* The loop is closed by a direct jump, and its only branch leaves it. */
static uint64_t __attribute__((noinline)) jump_walk(const struct node *head)
{
  uint64_t sum = 0;
  uint64_t value;

  __asm__ volatile("1:\n\t"
                   "ld %1, 8(%0)\n\t"
                   "add %2, %2, %1\n\t"
                   "ld %0, 0(%0)\n\t"
                   "beqz %0, 2f\n\t"
                   "j 1b\n"
                   "2:"
                   : "+r"(head), "=&r"(value), "+r"(sum)
                   :
                   : "memory");
  return sum;
}

/* Two instructions an iteration, so four iterations fill a group. */
static const struct node *__attribute__((noinline)) chase(const struct node *head)
{
  __asm__ volatile("1:\n\t"
                   "ld %0, 0(%0)\n\t"
                   "bnez %0, 1b"
                   : "+r"(head)
                   :
                   : "memory");
  return head;
}

int main(void)
{
  struct node *head = build_list();
  uint64_t expected = 0;
  uint64_t first;
  uint64_t second;
  uint64_t strided;
  uint64_t jumped;
  int reached = 0;

  jumped = jump_walk(head);
  for (int i = 0; i < STRIDE_WORDS * STRIDE_ITEMS; i++)
    table[i] = (uint64_t)i;
  for (int i = 0; i < WALK_NODES; i++)
    expected += (uint64_t)i * 7 + 1;

  first = walk_sum(head, WALK_NODES);
  strided = stride_sum();
  second = walk_sum(head, WALK_NODES);
  for (int round = 0; round < CHASE_ROUNDS; round++)
    reached += chase(head) == 0;

  if (first != expected || second != expected)
    return 1;
  if (strided != (uint64_t)STRIDE_WORDS * STRIDE_ITEMS * (STRIDE_ITEMS - 1) / 2)
    return 2;
  if (jumped != (uint64_t)NODES * (7 * (NODES - 1) + 2) / 2)
    return 3;
  return reached != CHASE_ROUNDS;
}
