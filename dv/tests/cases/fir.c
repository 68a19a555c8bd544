/* Fixed-point filter kernels */

#include "prog.h"

#define SAMPLES PICK(200, 16)
#define MAX_TAPS 31
#define HISTORY (MAX_TAPS - 1)
#define SECTIONS 2

static int16_t input[HISTORY + 256];
static int16_t output[256];
static int16_t expected[256];
static int64_t accumulator[256];
static int16_t taps[MAX_TAPS];

/* Q14 biquad coefficients b0, b1, b2, a1, a2 of a low-pass cascade */
static const int16_t biquad[SECTIONS][5] = {
  {1034, 2068, 1034, -21880, 9632},
  {2334, 4668, 2334, -14536, 7488},
};

/* Clamp to the Q15 range with sign masks, so the kernels hold no branch */
static inline int32_t saturate(int64_t value)
{
  int64_t excess = 32767 - value;
  value += excess & (excess >> 63);
  int64_t deficit = value + 32768;
  value -= deficit & (deficit >> 63);
  return (int32_t)value;
}

/* Filter with a direct-form FIR, one output at a time */
static NOINLINE void fir(const int16_t *history, int16_t *out, int count, int tap_count)
{
  for (int n = 0; n < count; n++) {
    const int16_t *x = history + n;
    int64_t acc = 1 << 14;
    for (int k = 0; k < tap_count; k++)
      acc += taps[k] * x[tap_count - 1 - k];
    out[n] = (int16_t)saturate(acc >> 15);
  }
}

/* Filter one tap at a time across every output */
static NOINLINE void fir_reference(int count, int tap_count)
{
  for (int n = 0; n < count; n++)
    accumulator[n] = 1 << 14;
  for (int k = 0; k < tap_count; k++) {
    const int16_t *x = input + HISTORY - k;
    for (int n = 0; n < count; n++)
      accumulator[n] += (int64_t)taps[k] * x[n];
  }
  for (int n = 0; n < count; n++)
    expected[n] = (int16_t)saturate(accumulator[n] >> 15);
}

/* Run the biquad cascade in place with its state in registers */
static NOINLINE void iir(int16_t *samples, int count)
{
  for (int s = 0; s < SECTIONS; s++) {
    const int16_t *c = biquad[s];
    int32_t x1 = 0, x2 = 0, y1 = 0, y2 = 0;
    for (int n = 0; n < count; n++) {
      int32_t x0 = samples[n];
      int32_t acc = c[0] * x0 + c[1] * x1 + c[2] * x2 - c[3] * y1 - c[4] * y2 + (1 << 13);
      int32_t y0 = saturate(acc >> 14);
      samples[n] = (int16_t)y0;
      x2 = x1;
      x1 = x0;
      y2 = y1;
      y1 = y0;
    }
  }
}

/* Run the biquad cascade over arrays with two leading zeros */
static NOINLINE void iir_reference(int count)
{
  static int32_t x[256 + 2];
  static int32_t y[256 + 2];
  for (int n = 0; n < count; n++)
    y[n + 2] = input[HISTORY + n];
  for (int s = 0; s < SECTIONS; s++) {
    for (int n = 0; n < count + 2; n++)
      x[n] = n < 2 ? 0 : y[n];
    y[0] = 0;
    y[1] = 0;
    for (int n = 2; n < count + 2; n++) {
      int64_t acc = (int64_t)biquad[s][0] * x[n] + (int64_t)biquad[s][1] * x[n - 1] +
                    (int64_t)biquad[s][2] * x[n - 2] - (int64_t)biquad[s][3] * y[n - 1] -
                    (int64_t)biquad[s][4] * y[n - 2] + (1 << 13);
      y[n] = saturate(acc >> 14);
    }
  }
  for (int n = 0; n < count; n++)
    expected[n] = (int16_t)y[n + 2];
}

/* Smooth with a first-order Q15 low-pass and return the sum of outputs */
static NOINLINE int64_t smooth(const int16_t *samples, int count, int16_t alpha)
{
  int32_t state = 0;
  int64_t total = 0;
  for (int n = 0; n < count; n++) {
    state += ((samples[n] - state) * alpha) >> 15;
    total += state;
  }
  return total;
}

static int compare(int count)
{
  int errors = 0;
  for (int n = 0; n < count; n++)
    errors += output[n] != expected[n];
  return errors;
}

int main(void)
{
  static const int tap_counts[] = {4, 8, 16, 31};
  uint32_t seed = 0xace1u;
  int errors = 0;

  /* Make a loud random input that saturates now and then */
  for (int n = 0; n < HISTORY + SAMPLES; n++)
    input[n] = (int16_t)(next_random(&seed) & 0xffff);

  /* Run the FIR at every tap count */
  for (int t = 0; t < ARRAY_SIZE(tap_counts); t++) {
    int tap_count = tap_counts[t];
    for (int k = 0; k < tap_count; k++)
      taps[k] = (int16_t)((next_random(&seed) & 0x7fff) - 0x4000);
    fir(input + HISTORY - (tap_count - 1), output, SAMPLES, tap_count);
    fir_reference(SAMPLES, tap_count);
    errors += compare(SAMPLES);
  }

  /* Run the IIR cascade on a noisy square wave */
  for (int n = 0; n < SAMPLES; n++) {
    int32_t level = (n & 8) ? 30000 : -30000;
    input[HISTORY + n] = (int16_t)(level + (int32_t)(next_random(&seed) & 0x7ff) - 0x400);
    output[n] = input[HISTORY + n];
  }
  iir(output, SAMPLES);
  iir_reference(SAMPLES);
  errors += compare(SAMPLES);

  /* Check the smoother against a constant input */
  for (int n = 0; n < SAMPLES; n++)
    output[n] = 16384;
  int64_t total = smooth(output, SAMPLES, 8192);
  if (total <= 0 || total >= (int64_t)16384 * SAMPLES)
    errors++;

  return errors != 0;
}
