# Loop of ten instructions in 17 parcels, called with the same trip count on every pass

#include "prog.h"

#define PASSES PICK(200, 40)
#define TRIP 274

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd s0, 0(sp)
  li s0, PASSES
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0

  # Check that the loop head and its branch each start a window
  expect_offset head, 0
  expect_offset block_b, 0

  # Call the kernel with a fixed trip count, so the loop predictor learns its exit
outer:
  li a0, TRIP
  call kernel
  addi s0, s0, -1
  bne s0, zero, outer

  # Check the sums of every pass
  li t1, PASSES * TRIP
  bne a1, t1, fail
  li t1, PASSES * TRIP * 2
  bne a2, t1, fail
  li t1, PASSES * TRIP * 3
  bne a3, t1, fail
  li t1, PASSES * TRIP * 4
  bne a4, t1, fail
  li a0, 0
  j done
fail:
  li a0, 1
done:
  ld ra, 8(sp)
  ld s0, 0(sp)
  addi sp, sp, 16
  ret

# Block A holds seven 32-bit and two 16-bit instructions in its 16 parcels, and block B only the
# 16-bit branch that closes the loop
kernel:
  at_parcel 0
head:
  .option norvc
  addi a1, a1, 1
  addi a2, a2, 1
  addi a3, a3, 1
  .option rvc
  c.addi a4, 2
  .option norvc
  addi a2, a2, 1
  addi a3, a3, 1
  addi a3, a3, 1
  addi a4, a4, 2
  .option rvc
  c.addi a0, -1
block_b:
  c.bnez a0, head
  ret
