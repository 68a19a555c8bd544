# Straight-line code in a loop

#include "prog.h"

#define PASSES PICK(16, 2)
#define GROUPS 768

  .option norelax
  .text
  .globl main
main:
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li t0, PASSES

  # Run 4 steps per group, two of them compressed
pass:
  .rept GROUPS
  .option rvc
  c.addi a0, 1
  .option norvc
  addi a1, a1, 3
  .option rvc
  c.xor a2, a0
  .option norvc
  add a3, a3, a1
  .endr
  .option rvc
  addi t0, t0, -1

  # Close the loop with a jump, because a branch cannot reach back over the body
  beq t0, zero, 1f
  j pass
1:

  # Compare the step counts with their closed forms
  li t1, PASSES * GROUPS
  bne a0, t1, fail
  li t1, 3 * PASSES * GROUPS
  bne a1, t1, fail
  li t1, 3 * PASSES * GROUPS * (PASSES * GROUPS + 1) / 2
  bne a3, t1, fail
  li a0, 0
  ret

fail:
  li a0, 1
  ret
