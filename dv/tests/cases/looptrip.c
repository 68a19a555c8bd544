/* Counted loops, each with its own fixed trip count past the global history */

#include "prog.h"

#define PASSES PICK(120, 12)
#define LONG_TRIP 300
#define SHORT_TRIP 37

static int32_t data[64];

/* Weighted sum over the long trip, its own loop branch */
static NOIPA int64_t weighted_long(const int32_t *values)
{
  int64_t total = 0;
  for (int i = 0; i < LONG_TRIP; i++)
    total += (int64_t)values[i & 63] * i;
  return total;
}

/* Weighted sum over the short trip, a second loop branch */
static NOIPA int64_t weighted_short(const int32_t *values)
{
  int64_t total = 0;
  for (int i = 0; i < SHORT_TRIP; i++)
    total += (int64_t)values[i & 63] * (i + 1);
  return total;
}

int main(void)
{
  int64_t long_sum = 0;
  int64_t short_sum = 0;
  int errors = 0;

  for (int i = 0; i < ARRAY_SIZE(data); i++)
    data[i] = 5 * i + 3;

  for (int pass = 0; pass < PASSES; pass++) {
    int64_t now_long = weighted_long(data);
    int64_t now_short = weighted_short(data);
    if (pass == 0) {
      long_sum = now_long;
      short_sum = now_short;
    }
    if (now_long != long_sum || now_short != short_sum)
      errors++;
  }
  return errors != 0;
}
