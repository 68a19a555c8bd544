# A counted loop whose block also holds a break

#include "prog.h"

#define REPS PICK(400, 64)
#define TRIP 24

  .option norelax
  .text
  .globl main
main:
  # Check the layout before anything else
  expect_offset loop, 0
  expect_offset close, 8

  li s0, REPS
  li s1, 0
  li s2, 0
  li t3, TRIP
pass:
  # Break at iteration 3, 7, 11 or 15 in every fourth pass, else run the whole trip
  andi t1, s1, 3
  mv a5, t3
  bnez t1, 1f
  andi a5, s1, 12
  addi a5, a5, 3
1:
  li t0, 0
  at_parcel 0
loop:
  .option norvc
  beq t0, a5, out
  .option rvc
  c.add s2, t0
  c.addi t0, 1
close:
  .option norvc
  blt t0, t3, loop
  .option rvc
out:
  addi s1, s1, 1
  addi s0, s0, -1
  bnez s0, pass

  # Compare the sum with the closed form: 276 per whole trip, 3, 21, 55 or 105 per break
  li t0, (REPS / 4) * 3 * 276 + (REPS / 16) * (3 + 21 + 55 + 105)
  bne s2, t0, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
