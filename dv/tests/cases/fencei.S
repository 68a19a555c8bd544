# fence.i at the end of a 32-byte window

#include "prog.h"

#define REPS PICK(300, 60)

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)

  # Check the layout before anything else
  expect_offset fence_first, 28
  expect_offset fence_after_branch, 28
  expect_offset fence_in_call, 28
  expect_offset fence_straddling, 30

  li s0, REPS
  li s1, 0
pass:
  # Fence at the end of a window of plain code
  at_parcel 14
  .option norvc
fence_first:
  fence.i

  # Fence right after a taken branch into the same window
  andi a0, s0, 1
  .option rvc
  .balign 32
  c.addi s1, 1
  c.beqz a0, 1f
  c.addi s1, 2
1:
  .rept 11
  c.nop
  .endr
  .option norvc
fence_after_branch:
  fence.i

  # Fence as the last instruction before a return
  jal ra, fenced_leaf

  # Fence that straddles into the next window
  at_parcel 15
  .option norvc
fence_straddling:
  fence.i

  addi s0, s0, -1
  bne s0, zero, pass

  # Compare the count with the expected one
  li t0, REPS + REPS / 2 * 2 + REPS * 4
  li a0, 0
  beq s1, t0, done
fail:
  li a0, 1
done:
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

# Leaf whose window ends in fence.i before the return
  .option rvc
  .balign 32
fenced_leaf:
  .option norvc
  addi s1, s1, 4
  .option rvc
  .rept 12
  c.nop
  .endr
  .option norvc
fence_in_call:
  fence.i
  .option rvc
  c.jr ra
