/* The same code run in phases that the testbench places in different contexts */

#include "prog.h"

#define PHASES PICK(48, 12)
#define SYS_GETPID 172

static int32_t values[64];

/* Ask for the process ID, the point where the testbench switches the context */
static inline long get_pid(void)
{
  register long number asm("a7") = SYS_GETPID;
  register long result asm("a0");
  asm volatile("ecall" : "=r"(result) : "r"(number) : "memory");
  return result;
}

/* Sum a tree of calls, so that returns need the return stack */
static NOIPA int32_t descend(int32_t depth)
{
  if (depth <= 0)
    return 1;
  return descend(depth - 1) + descend(depth - 2) + 1;
}

/* Apply one operation through a jump table */
static NOIPA int32_t apply(int32_t op, int32_t acc, int32_t value)
{
  switch (op) {
  case 0: return acc + value;
  case 1: return acc - value;
  case 2: return acc ^ value;
  case 3: return acc + 2 * value;
  case 4: return acc | (value & 15);
  case 5: return acc - 3 * value;
  case 6: return acc + (value >> 1);
  case 7: return acc ^ (value << 2);
  default: return acc;
  }
}

/* Switch contexts from inside a call, so that its return pops an entry of the old context */
static NOIPA int32_t switch_inside(int32_t value)
{
  long pid = get_pid();
  return value + (pid > 0);
}

/* Run every kind of branch once over the data */
static NOIPA int32_t kernel(void)
{
  int32_t acc = 0;
  for (int i = 0; i < ARRAY_SIZE(values); i++) {
    if (values[i] & 1)
      acc += values[i];
    else
      acc -= values[i] >> 2;
    acc = apply(i & 7, acc, values[i]);
  }
  return acc + descend(6);
}

int main(void)
{
  uint32_t state = 12345;
  int32_t first = 0;
  int errors = 0;

  for (int i = 0; i < ARRAY_SIZE(values); i++)
    values[i] = (int32_t)(next_random(&state) & 0xFFFF);

  for (int phase = 0; phase < PHASES; phase++) {
    int32_t result = kernel();
    if (phase == 0)
      first = result;
    if (result != first)
      errors++;

    /* End the phase with a switch, from inside a call every other phase */
    if (phase & 1) {
      if (switch_inside(phase) != phase + 1)
        errors++;
    } else if (get_pid() <= 0) {
      errors++;
    }
  }
  return errors != 0;
}
