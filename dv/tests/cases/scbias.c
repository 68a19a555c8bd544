/* Branches with random outcomes and a strong bias, which the global history cannot explain */

#include "prog.h"

#define ROUNDS PICK(40000, 4000)

/* Count the outcomes of three biased branches over random values */
static NOIPA int64_t biased(uint32_t *state, int rounds, int64_t *taken)
{
  int64_t total = 0;
  for (int i = 0; i < rounds; i++) {
    uint32_t value = next_random(state);
    if ((value & 3) != 0) {
      total += value & 0xFF;
      taken[0]++;
    }
    if ((value & 0x70) != 0x10) {
      total ^= value >> 8;
      taken[1]++;
    }
    if ((value >> 29) == 0) {
      total -= 7;
      taken[2]++;
    }
  }
  return total;
}

int main(void)
{
  uint32_t state = 2463534242u;
  int64_t taken[3] = {0, 0, 0};
  biased(&state, ROUNDS, taken);

  /* Check that every bias came out near its share */
  int errors = 0;
  if (taken[0] < ROUNDS / 2 || taken[1] < ROUNDS / 2 || taken[2] > ROUNDS / 4)
    errors++;
  return errors != 0;
}
