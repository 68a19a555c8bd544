# A two-block loop whose first block ends in a 32-bit instruction at parcel 15, so that the loop
# buffer replays a block that ends inside an instruction

#include "prog.h"

#define PASSES PICK(200, 40)
#define TRIP 40
#define FILL 15

  .option norelax
  .text
  .globl main
main:
  # Check the layout before anything else
  expect_offset straddle, 30

  li s0, PASSES
  li s1, 0
  li s2, 0
pass:
  li a5, TRIP
  at_parcel 0
loop:
  .rept FILL
  c.addi s1, 1
  .endr
straddle:
  .option norvc
  addi s2, s2, 3
  .option rvc
  c.addi a5, -1
  c.bnez a5, loop
  addi s0, s0, -1
  bnez s0, pass

  # Check the sums of every pass
  li t1, PASSES * TRIP * FILL
  bne s1, t1, fail
  li t1, PASSES * TRIP * 3
  bne s2, t1, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret
