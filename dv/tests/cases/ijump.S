# One indirect jump that goes to three targets in turn

#include "prog.h"

#define REPS PICK(6000, 1500)

# The jump at dispatch goes to the targets in the order 0, 1, 2, 0, ... The counter's wrap gives
# the global history a period of three, and each target jumps back from another parcel, so the
# path history also tells them apart. The indirect tables learn every target, while the BTB slot
# of the jump keeps the one it was first written with.

  .option norelax
  .text
  .globl main
main:
  li s0, REPS
  li s3, 0
  li a1, 0
  la s2, targets

  # Pick the target of this pass and jump
  at_parcel 0
loop:
  slli t2, s3, 3
  add t2, s2, t2
  ld t2, 0(t2)
dispatch:
  jr t2

  .option norvc
  at_parcel 0
target0:
  addi a1, a1, 1
  j back
  at_parcel 1
target1:
  addi a1, a1, 2
  j back
  at_parcel 2
target2:
  addi a1, a1, 4
  j back

  # Step the counter, which wraps after 2
  at_parcel 0
back:
  addi s3, s3, 1
  li t1, 3
  blt s3, t1, 1f
  li s3, 0
1:
  addi s0, s0, -1
  bne s0, zero, loop

  # Check the sum
  li t0, (REPS / 3) * 7 + (REPS % 3 > 0) * 1 + (REPS % 3 > 1) * 2
  bne a1, t0, fail
  li a0, 0
  ret
fail:
  li a0, 1
  ret

  .section .rodata
  .balign 8
targets:
  .dword target0, target1, target2
