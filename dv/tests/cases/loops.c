/* Counted loops */

#include "prog.h"

#define SENTINEL (-1)

static int32_t data[100];

/* Weighted sum of the first trip elements */
static NOIPA int64_t weighted_sum(const int32_t *values, int trip)
{
  int64_t total = 0;
  for (int i = 0; i < trip; i++)
    total += (int64_t)values[i] * (i + 1);
  return total;
}

/* Weighted sum that stops at the sentinel */
static NOIPA int64_t weighted_sum_until(const int32_t *values, int trip)
{
  int64_t total = 0;
  for (int i = 0; i < trip; i++) {
    if (values[i] == SENTINEL)
      break;
    total += (int64_t)values[i] * (i + 1);
  }
  return total;
}

/* Sum the pass numbers of a nested loop */
static NOIPA int64_t nested(int outer, int inner)
{
  int64_t total = 0;
  for (int i = 0; i < outer; i++) {
    for (int j = 0; j < inner; j++)
      total += i * inner + j;
  }
  return total;
}

/* Closed form of the weighted sum of 3i+1 over the first count elements */
static int64_t expected_sum(int64_t count)
{
  return (count - 1) * count * (2 * count - 1) / 2 + 2 * count * (count - 1) + count;
}

int main(void)
{
  static const int trips[] = {3, 7, 10, 100};
  int errors = 0;

  for (int i = 0; i < ARRAY_SIZE(data); i++)
    data[i] = 3 * i + 1;

  for (int pass = 0; pass < PICK(100, 10); pass++) {
    for (int t = 0; t < ARRAY_SIZE(trips); t++) {
      int trip = trips[t];
      if (weighted_sum(data, trip) != expected_sum(trip))
        errors++;

      /* Break halfway in every fifth pass */
      int stop = trip;
      if (pass % 5 == 3) {
        stop = trip / 2;
        data[stop] = SENTINEL;
      }
      if (weighted_sum_until(data, trip) != expected_sum(stop))
        errors++;
      if (stop != trip)
        data[stop] = 3 * stop + 1;
    }
  }

  /* Run a nested loop of 7 by 10, which sums 0 to 69 */
  for (int pass = 0; pass < PICK(20, 2); pass++) {
    if (nested(7, 10) != 69 * 70 / 2)
      errors++;
  }

  return errors != 0;
}
