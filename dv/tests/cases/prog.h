/* Shared helpers for the test programs */

#ifndef PROG_H
#define PROG_H

/* SHORT selects the smoke-test variant of a program */
#ifdef SHORT
#define PICK(full, brief) (brief)
#else
#define PICK(full, brief) (full)
#endif

#ifdef __ASSEMBLER__

/* Place the next instruction at a parcel of a fresh 32-byte window */
.macro at_parcel parcel
  .option rvc
  .balign 32
  .rept \parcel
  c.nop
  .endr
.endm

/* Branch to fail unless a label sits at a byte offset of its window */
.macro expect_offset label, offset
  la t6, \label
  andi t6, t6, 31
  li t5, \offset
  bne t6, t5, fail
.endm

#else

typedef unsigned char uint8_t;
typedef unsigned short uint16_t;
typedef unsigned int uint32_t;
typedef unsigned long uint64_t;
typedef signed char int8_t;
typedef short int16_t;
typedef int int32_t;
typedef long int64_t;

#define NOINLINE __attribute__((noinline))
#define NOIPA __attribute__((noipa))
#define ARRAY_SIZE(a) ((int)(sizeof(a) / sizeof((a)[0])))

/* Return a pseudo-random 32-bit value (xorshift32) */
static inline uint32_t next_random(uint32_t *state)
{
  uint32_t x = *state;
  x ^= x << 13;
  x ^= x >> 17;
  x ^= x << 5;
  *state = x;
  return x;
}

int main(void);

#endif

#endif
