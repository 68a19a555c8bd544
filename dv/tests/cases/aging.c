/* Many branches with random outcomes, so that TAGE allocations keep failing */

#include "prog.h"

#define ROUNDS PICK(12000, 1500)

/* Take eight unrelated random branches per round */
static NOIPA uint32_t scatter(uint32_t *state, int rounds)
{
  uint32_t total = 0;
  for (int i = 0; i < rounds; i++) {
    uint32_t value = next_random(state);
    if (value & 0x1)
      total += 3;
    if (value & 0x20)
      total ^= 0x55;
    if (value & 0x400)
      total += total >> 3;
    if (value & 0x8000)
      total -= 11;
    if (value & 0x40000)
      total ^= i;
    if (value & 0x800000)
      total += 7;
    if (value & 0x10000000)
      total = (total << 1) | (total >> 31);
    if (value & 0x80000000)
      total ^= 0x3C3C;
  }
  return total;
}

int main(void)
{
  uint32_t state = 1u;
  uint32_t first = scatter(&state, ROUNDS);
  state = 1u;
  return scatter(&state, ROUNDS) != first;
}
