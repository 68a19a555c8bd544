# Three branches within 14 bytes

#include "prog.h"

#define REPS PICK(2048, 256)

# Three branches spanning 14 bytes, each skipping one counting step
.macro dense_group first, second, third
  .option norvc
  beq \first, zero, 1f
  .option rvc
  c.addi a2, 1
1:
  c.beqz \second, 2f
  c.addi a3, 1
2:
  .option norvc
  bne \third, zero, 3f
  .option rvc
  c.addi a4, 1
3:
.endm

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -48
  sd ra, 40(sp)
  sd s0, 32(sp)
  sd s2, 24(sp)
  sd s3, 16(sp)
  sd s4, 8(sp)
  sd s5, 0(sp)

  # Check the layout before anything else
  expect_offset aligned_group, 0
  expect_offset straddling_group, 20
  expect_offset crossing_group, 24

  li s0, REPS
  li a2, 0
  li a3, 0
  li a4, 0
  li s3, 0
  li s4, 0
  li s5, 0
  li s2, 0x1d872b41

  # Take the aligned group on counter bits 0, 1 and 2
pass:
  andi t0, s0, 1
  andi a0, s0, 2
  andi t1, s0, 4
  seqz t1, t1
  .option rvc
  .balign 32
aligned_group:
  dense_group t0, a0, t1

  # Take the group whose last branch straddles on a rotating 32-bit pattern
  srliw t2, s2, 1
  slliw t3, s2, 31
  or s2, t2, t3
  andi t0, s2, 1
  andi a1, s2, 2
  andi t1, s2, 4
  add s3, s3, t0
  srli t2, a1, 1
  add s4, s4, t2
  srli t2, t1, 2
  add s5, s5, t2
  at_parcel 10
straddling_group:
  dense_group t0, a1, t1

  # Take the group that crosses a window on counter bits 3, 4 and 5
  andi t0, s0, 8
  andi a0, s0, 16
  andi t1, s0, 32
  seqz t1, t1
  at_parcel 12
crossing_group:
  dense_group t0, a0, t1

  addi s0, s0, -1
  bne s0, zero, pass

  # Compare each skip count with the expected one
  li t2, REPS
  add t0, s3, t2
  bne a2, t0, fail
  add t0, s4, t2
  bne a3, t0, fail
  li t0, REPS * 2
  sub t0, t0, s5
  bne a4, t0, fail
  li a0, 0
  j done

fail:
  li a0, 1
done:
  ld ra, 40(sp)
  ld s0, 32(sp)
  ld s2, 24(sp)
  ld s3, 16(sp)
  ld s4, 8(sp)
  ld s5, 0(sp)
  addi sp, sp, 48
  ret
