/* Short counted loop entered after a random branch that resolves late */

#include "prog.h"

#define PASSES PICK(600, 120)
#define TRIP 12

static int32_t data[TRIP];
static int32_t odd_passes;

static NOINLINE void count_odd(void)
{
  odd_passes++;
}

/* Sum the data in a loop with no other branch in its body */
static NOIPA int64_t sum_data(int32_t scale)
{
  int64_t total = 0;
  for (int i = 0; i < TRIP; i++)
    total += data[i] * scale;
  return total;
}

int main(void)
{
  uint32_t seed = 0xbeefu;
  int64_t first = 0;
  int errors = 0;
  int odd = 0;

  for (int i = 0; i < TRIP; i++)
    data[i] = 3 * i + 1;

  /* Branch on random data just before the loop, so the loop runs while that branch is unresolved */
  for (int pass = 0; pass < PASSES; pass++) {
    if (next_random(&seed) & 1) {
      count_odd();
      odd++;
    }
    int64_t total = sum_data(5);
    if (pass == 0)
      first = total;
    errors += total != first;
  }
  errors += odd != odd_passes;
  return errors != 0;
}
