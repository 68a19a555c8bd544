/* Recursive tree walks */

#include "prog.h"

#define NODE_COUNT PICK(255, 31)
#define RANDOM_KEYS PICK(200, 24)
#define MAX_DEPTH 32
#define NONE (-1)

static int16_t left[256];
static int16_t right[256];
static int32_t key[256];
static int used;

/* Build a balanced tree over the keys low to high */
static NOINLINE int build(int low, int high)
{
  if (low > high)
    return NONE;
  int middle = (low + high) / 2;
  int node = used++;
  key[node] = middle;
  left[node] = build(low, middle - 1);
  right[node] = build(middle + 1, high);
  return node;
}

/* Insert a node below root and return the depth it lands at */
static NOINLINE int insert(int root, int node, int depth)
{
  if (key[node] < key[root]) {
    if (left[root] == NONE) {
      left[root] = node;
      return depth + 1;
    }
    return insert(left[root], node, depth + 1);
  }
  if (right[root] == NONE) {
    right[root] = node;
    return depth + 1;
  }
  return insert(right[root], node, depth + 1);
}

static NOINLINE int64_t sum(int node)
{
  if (node == NONE)
    return 0;
  return sum(left[node]) + key[node] + sum(right[node]);
}

static NOINLINE int count(int node)
{
  if (node == NONE)
    return 0;
  return count(left[node]) + 1 + count(right[node]);
}

static NOINLINE int height(int node)
{
  if (node == NONE)
    return 0;
  int left_height = height(left[node]);
  int right_height = height(right[node]);
  return 1 + (left_height > right_height ? left_height : right_height);
}

static NOINLINE int find(int node, int32_t wanted)
{
  if (node == NONE)
    return 0;
  if (wanted == key[node])
    return 1;
  return find(wanted < key[node] ? left[node] : right[node], wanted);
}

static NOINLINE uint32_t fib(uint32_t n)
{
  if (n < 2)
    return n;
  return fib(n - 1) + fib(n - 2);
}

/* Check a walk of the balanced tree */
static int check_balanced(void)
{
  int errors = 0;
  used = 0;
  int root = build(0, NODE_COUNT - 1);
  if (sum(root) != (int64_t)NODE_COUNT * (NODE_COUNT - 1) / 2)
    errors++;
  if (count(root) != NODE_COUNT)
    errors++;

  /* Compare the height with the bit length of the node count */
  int expected_height = 0;
  for (int n = NODE_COUNT; n != 0; n >>= 1)
    expected_height++;
  if (height(root) != expected_height)
    errors++;
  if (!find(root, NODE_COUNT / 3) || find(root, NODE_COUNT))
    errors++;
  return errors;
}

/* Check a tree of random even keys */
static int check_random(uint32_t *seed)
{
  int errors = 0;
  int deepest = 1;
  int64_t total = 0;
  used = RANDOM_KEYS;
  for (int node = 0; node < RANDOM_KEYS; node++) {
    left[node] = NONE;
    right[node] = NONE;
    key[node] = (int32_t)(next_random(seed) & 0xffff) * 2;
    total += key[node];
    if (node != 0) {
      int depth = insert(0, node, 1);
      deepest = depth > deepest ? depth : deepest;
    }
  }
  if (deepest > MAX_DEPTH || height(0) != deepest)
    errors++;
  if (sum(0) != total || count(0) != RANDOM_KEYS)
    errors++;
  for (int node = 0; node < RANDOM_KEYS; node++) {
    if (!find(0, key[node]) || find(0, key[node] + 1))
      errors++;
  }
  return errors;
}

int main(void)
{
  uint32_t seed = 0x9e3779b9u;
  int errors = 0;

  for (int rep = 0; rep < PICK(2, 1); rep++) {
    errors += check_balanced();
    errors += check_random(&seed);
  }

  /* Compare recursive Fibonacci with the loop */
  uint32_t previous = 0;
  uint32_t current = 1;
  for (uint32_t n = 1; n < PICK(17, 13); n++) {
    uint32_t next = previous + current;
    previous = current;
    current = next;
  }
  if (fib(PICK(17, 13)) != current)
    errors++;

  return errors != 0;
}
