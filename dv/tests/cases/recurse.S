# Recursion 32 and 33 deep

#include "prog.h"

#define REPS PICK(120, 24)

  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s0, REPS

  # Descend 32 then 33 levels and check the depth counted on the way up
1:
  li a0, 32
  call descend
  li t0, 32
  bne a0, t0, fail
  li a0, 33
  call descend
  li t0, 33
  bne a0, t0, fail

  # Descend 33 then 32 levels every fourth pass
  andi t1, s0, 3
  bnez t1, 2f
  li a0, 33
  call descend
  mv s1, a0
  li a0, 32
  call descend
  add a0, a0, s1
  li t0, 65
  bne a0, t0, fail
2:
  addi s0, s0, -1
  bnez s0, 1b
  li a0, 0
  j 3f

fail:
  li a0, 1
3:
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

# Return n after n nested activations of descend
descend:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi a0, a0, -1
  beqz a0, 1f
  call descend
1:
  addi a0, a0, 1
  ld ra, 8(sp)
  addi sp, sp, 16
  ret
