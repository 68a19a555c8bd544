# 32-bit instructions that straddle a 32-byte window

#include "prog.h"

#define REPS PICK(400, 40)
#define INNER 3
#define EXPECTED ((REPS + 1) / 2 + 16 * (REPS / 4) + 256 * REPS + 4096 * REPS + 65536 * INNER * REPS)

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
  expect_offset straddle_beq, 30
  expect_offset straddle_bne, 30
  expect_offset straddle_jump, 30
  expect_offset straddle_call, 30
  expect_offset straddle_indirect_call, 30
  expect_offset straddle_plain, 30
  expect_offset straddle_loop, 30
  expect_offset leaf, 30
  expect_offset straddle_return, 30
  expect_offset indirect_leaf, 30

  li s0, REPS
  li s1, 0
  la s2, indirect_leaf

  # Take a straddling beq on even passes
pass:
  andi t0, s0, 1
  at_parcel 15
  .option norvc
straddle_beq:
  beq t0, zero, 1f
  addi s1, s1, 1
1:

  # Take a straddling bne three passes in four
  andi t1, s0, 3
  at_parcel 15
  .option norvc
straddle_bne:
  bne t1, zero, 2f
  addi s1, s1, 16
2:

  # Jump, call and call indirectly from the last parcel
  at_parcel 15
  .option norvc
straddle_jump:
  jal zero, 3f
  .option rvc
  .balign 32
3:
  at_parcel 15
  .option norvc
straddle_call:
  jal ra, leaf
  at_parcel 15
  .option norvc
straddle_indirect_call:
  jalr ra, 0(s2)

  # Run a straddling non-branch and a loop closed by a straddling branch
  at_parcel 15
  .option norvc
straddle_plain:
  lui t2, 0x10
  li t3, INNER
  .option rvc
  .balign 32
4:
  .option norvc
  add s1, s1, t2
  addi t3, t3, -1
  .option rvc
  .rept 11
  c.nop
  .endr
  .option norvc
straddle_loop:
  bne t3, zero, 4b

  addi s0, s0, -1
  bne s0, zero, pass

  # Compare the count with the expected one
  li t0, EXPECTED
  bne s1, t0, fail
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

# Leaf that starts on the last parcel and returns from it
  at_parcel 15
  .option norvc
leaf:
  addi s1, s1, 256
  at_parcel 15
  .option norvc
straddle_return:
  jalr zero, 0(ra)

# Leaf reached by the indirect call
  at_parcel 15
  .option norvc
indirect_leaf:
  lui t4, 1
  add s1, s1, t4
  ret
