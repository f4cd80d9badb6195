#include "runtime.h"

#define NODE_COUNT 300

struct node {
  struct node *left;
  struct node *right;
  uint32_t key;
};

static struct node pool[NODE_COUNT];
static int pool_used;

static struct node *insert(struct node *root, uint32_t key)
{
  if (root == NULL) {
    struct node *leaf = &pool[pool_used++];

    leaf->key = key;
    return leaf;
  }
  if (key < root->key)
    root->left = insert(root->left, key);
  else
    root->right = insert(root->right, key);
  return root;
}

static int count(const struct node *root)
{
  if (root == NULL)
    return 0;
  return 1 + count(root->left) + count(root->right);
}

static int height(const struct node *root)
{
  int left_height;
  int right_height;

  if (root == NULL)
    return 0;
  left_height = height(root->left);
  right_height = height(root->right);
  return 1 + (left_height > right_height ? left_height : right_height);
}

/* Returns zero when the in-order walk is not ascending. */
static int in_order(const struct node *root, uint32_t *last, uint64_t *sum)
{
  if (root == NULL)
    return 1;
  if (!in_order(root->left, last, sum))
    return 0;
  if (root->key < *last)
    return 0;
  *last = root->key;
  *sum += root->key;
  return in_order(root->right, last, sum);
}

int main(void)
{
  uint32_t seed = 0x6a09e667;
  struct node *root = NULL;
  uint64_t sum_keys = 0;
  uint64_t sum_walk = 0;
  uint32_t last = 0;
  int levels;

  for (int i = 0; i < NODE_COUNT; i++) {
    uint32_t key = xorshift32(&seed) >> 12;

    root = insert(root, key);
    sum_keys += key;
  }

  if (count(root) != NODE_COUNT)
    return 1;
  levels = height(root);
  if (levels < 9 || levels > NODE_COUNT / 4)
    return 2;
  if (!in_order(root, &last, &sum_walk))
    return 3;
  return sum_walk != sum_keys ? 4 : 0;
}
