# An indirect call and a return in one 32-byte window, the call's target alternating

#include "prog.h"

#define REPS PICK(2000, 200)

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s2, 0(sp)

  # Check the layout before anything else
  expect_offset window, 0
  expect_offset window_call, 4
  expect_offset window_return, 12

  li s0, REPS
  la s1, leaf_one
  la s2, leaf_two
  li s3, 0
pass:
  # Pick the leaf from the pass parity, which the global history holds
  andi t0, s0, 1
  mv t1, s1
  beqz t0, 1f
  mv t1, s2
1:
  jal ra, window
  addi s0, s0, -1
  bnez s0, pass

  # Each pair of passes adds 1 and 2
  li t0, REPS / 2 * 3
  bne s3, t0, fail
  li a0, 0
  j done
fail:
  li a0, 1
done:
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  ld s2, 0(sp)
  addi sp, sp, 32
  ret

  # Call through t1 with t0 as the link register, and return, both within the window
  .balign 32
window:
  .option norvc
  addi s3, s3, 0
window_call:
  jalr t0, 0(t1)
  .option rvc
  c.nop
  c.nop
window_return:
  c.jr ra

leaf_one:
  addi s3, s3, 1
  jr t0
leaf_two:
  addi s3, s3, 2
  jr t0
