# Counted loop of two blocks that the loop buffer locks on every pass

#include "prog.h"

#define PASSES PICK(400, 120)
#define TRIP 40
#define STEPS 10

# The body is ten adds, the count and the closing branch, 48 bytes from a window start, so it
# fills one block and half of the next.

  .option norelax
  .text
  .globl main
main:
  li a0, 0
  li a1, 0
  li a2, 0
  li a4, PASSES

  # Enter the loop with the same trip count every pass, so the loop predictor becomes confident
  at_parcel 0
outer:
  li t0, TRIP
  at_parcel 0
  .option norvc
1:
  .rept STEPS / 2
  addi a1, a1, 1
  addi a2, a2, 2
  .endr
  addi t0, t0, -1
  bne t0, zero, 1b
  .option rvc

  # Leave the loop body in a block of its own
  addi a4, a4, -1
  bne a4, zero, outer

  # Check the sums of every pass
  li t1, PASSES * TRIP * (STEPS / 2)
  bne a1, t1, fail
  li t1, PASSES * TRIP * STEPS
  bne a2, t1, fail
  ret
fail:
  li a0, 1
  ret
