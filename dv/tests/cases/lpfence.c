/* fence.i after a short counted loop, so that the next run of the loop may be replayed */

#include "prog.h"

#define PASSES PICK(400, 80)
#define TRIP 20

static int32_t data[TRIP];

/* Sum the data in a loop with no other branch in its body */
static NOIPA int64_t sum_data(void)
{
  int64_t total = 0;
  for (int i = 0; i < TRIP; i++)
    total += data[i];
  return total;
}

int main(void)
{
  int64_t first = 0;
  int errors = 0;

  for (int i = 0; i < TRIP; i++)
    data[i] = 7 * i + 2;

  /* Run the loop twice, then synchronize the instruction stream */
  for (int pass = 0; pass < PASSES; pass++) {
    int64_t total = sum_data() + sum_data();
    if (pass == 0)
      first = total;
    errors += total != first;
    __asm__ volatile("fence.i" ::: "memory");
  }
  return errors != 0;
}
