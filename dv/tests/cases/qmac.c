/* Fixed-point multiply-accumulate loops that a loop buffer can hold */

#include "prog.h"

#define PASSES PICK(400, 40)
#define TAPS 40
#define FRAME 24

static int16_t coeff[TAPS];
static int16_t signal[TAPS + FRAME];
static int16_t scaled[FRAME];
static int64_t sums[2];

/* Clamp to the Q15 range with sign masks, so the loop bodies hold no other branch */
static inline int32_t saturate(int32_t value)
{
  int32_t excess = 32767 - value;
  value += excess & (excess >> 31);
  int32_t deficit = value + 32768;
  value -= deficit & (deficit >> 31);
  return value;
}

/* Run a Q15 dot product, then scale a frame right after it */
static NOIPA int64_t kernel(const int16_t *window, int16_t gain)
{
  int64_t acc = 0;
  for (int k = 0; k < TAPS; k++)
    acc += coeff[k] * window[k];

  int64_t total = 0;
  for (int n = 0; n < FRAME; n++) {
    int32_t value = saturate((window[n] * gain) >> 14);
    scaled[n] = (int16_t)value;
    total += value;
  }
  return acc + total;
}

int main(void)
{
  uint32_t seed = 0x5eedu;
  int errors = 0;

  for (int k = 0; k < TAPS; k++)
    coeff[k] = (int16_t)((next_random(&seed) & 0x7fff) - 0x4000);
  for (int n = 0; n < TAPS + FRAME; n++)
    signal[n] = (int16_t)(next_random(&seed) & 0xffff);

  /* Repeat the kernel on two alternating windows and check that each result repeats */
  for (int pass = 0; pass < PASSES; pass++) {
    int64_t result = kernel(signal + (pass & 1), 24576);
    if (pass < 2)
      sums[pass] = result;
    else if (result != sums[pass & 1])
      errors++;
  }
  return errors != 0;
}
