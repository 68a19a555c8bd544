# A counted loop of one block per iteration, so that every block in flight holds a record of the
# same loop entry

#include "prog.h"

#define PASSES PICK(600, 120)
#define TRIP 24

  .option norelax
  .text
  .globl main
main:
  # Check the layout before anything else
  expect_offset loop, 0
  expect_offset close, 4

  li s0, PASSES
  li s2, 0
  li t3, TRIP
pass:
  li t0, 0
  at_parcel 0
loop:
  c.add s2, t0
  c.addi t0, 1
close:
  .option norvc
  blt t0, t3, loop
  .option rvc
  addi s0, s0, -1
  bnez s0, pass

  # Compare the sum with the closed form, 276 per pass
  li t0, PASSES * 276
  bne s2, t0, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
