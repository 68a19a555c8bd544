# Random conditional branches in more blocks than the loop predictor has entries

#include "prog.h"

#define REPS PICK(600, 150)
#define BRANCHES 48
#define SEED 0x9e3779b97f4a7c15

# Each branch tests one bit of a fresh random word and sits in a 32-byte window of its own. Both of
# its paths leave the window at its end, so every block holds one branch and starts the window. TAGE cannot learn
# the bits, so the loop predictor allocates often, fills all 32 entries and ages them.

  .option norelax
  .option norvc
  .text

# Add 1 to a1 when bit of s2 is set, in one window of eight instructions
.macro random_branch bit
  srli t2, s2, \bit
  andi t2, t2, 1
  beq t2, zero, 1f
  addi a1, a1, 1
  nop
  nop
  nop
  nop
1:
.endm

  .globl main
main:
  li s0, REPS
  li s2, SEED
  li a1, 0
  li a2, 0

  # Draw the next word (xorshift64)
  .balign 32
loop:
  slli t0, s2, 13
  xor s2, s2, t0
  srli t0, s2, 7
  xor s2, s2, t0
  slli t0, s2, 17
  xor s2, s2, t0
  nop
  nop

  .irp bit, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23, \
    24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 37, 38, 39, 40, 41, 42, 43, 44, 45, 46, 47
  random_branch \bit
  .endr

  # Count the same bits without branches
  li t3, 0
  li t4, BRANCHES
  mv t5, s2
2:
  andi t6, t5, 1
  add a2, a2, t6
  srli t5, t5, 1
  addi t4, t4, -1
  bne t4, t3, 2b

  addi s0, s0, -1
  bne s0, zero, loop

  # Check the count
  bne a1, a2, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
