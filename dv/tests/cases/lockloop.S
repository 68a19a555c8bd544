# Counted loop of three full blocks that the loop buffer locks

#include "prog.h"

#define PASSES PICK(40, 8)
#define TRIP 400
#define STEPS 22

  .option norelax
  .text
  .globl main
main:
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, PASSES

  # Enter the loop with the same trip count every pass, so the loop predictor becomes confident
  at_parcel 0
outer:
  li t0, TRIP
  .option norvc
1:
  .set step, 0
  .rept STEPS
    .if step % 3 == 0
      addi a1, a1, 1
    .elseif step % 3 == 1
      addi a2, a2, 2
    .else
      addi a3, a3, 3
    .endif
    .set step, step + 1
  .endr
  addi t0, t0, -1
  bne t0, zero, 1b
  .option rvc

  # Leave the loop body in a block of its own
  addi a4, a4, -1
  bne a4, zero, outer

  # Check the sums of every pass
  li t1, PASSES * TRIP * ((STEPS + 2) / 3)
  bne a1, t1, fail
  li t1, PASSES * TRIP * 2 * ((STEPS + 1) / 3)
  bne a2, t1, fail
  li t1, PASSES * TRIP * 3 * (STEPS / 3)
  bne a3, t1, fail
  ret
fail:
  li a0, 1
  ret
