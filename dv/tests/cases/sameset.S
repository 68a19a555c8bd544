# Two functions of one 512 KiB region whose entry blocks share a BTB set

#include "prog.h"

#define REPS PICK(5000, 1200)
#define FIRST 0x83abe0
#define SECOND 0x87e5c6

# The entry blocks start at byte addresses 0x83abe0 and 0x87e5c6, both in BTB set 282. They differ
# in address bits 10 to 18, which the tag must keep apart. Each is called through a call site of
# its own, an indirect call with one target, from a loop near 0x10000.

  .option norelax
  .text
  .globl main
main:
  mv s4, ra

  # Check the layout
  la t0, first
  li t1, FIRST
  bne t0, t1, fail
  la t0, second
  li t1, SECOND
  bne t0, t1, fail

  li s0, REPS
  li a1, 0
  li a2, 0
  la s2, first
  la s3, second

  # Call both functions in turn. The loop is left by a taken branch and main returns through an
  # indirect jump, so that no code run once after the warmup raises a decode redirect.
loop:
  jalr s2
  jalr s3
  addi s0, s0, -1
  beq s0, zero, done
  j loop

  # Check the sums
done:
  li t0, REPS * 3
  bne a1, t0, fail
  li t0, REPS * 12
  bne a2, t0, fail
  li a0, 0
  jr s4

fail:
  li a0, 1
  jr s4

  # First function: three adds and a jump to its return
  .section .text.first, "ax"
  .option norvc
first:
  addi a1, a1, 1
  addi a1, a1, 2
  addi t2, a1, 0
  j 1f
  .rept 12
  nop
  .endr
1:
  ret

  # Second function: two adds and a jump to its return in the same 32 bytes
  .section .text.second, "ax"
  .option norvc
second:
  addi a2, a2, 5
  addi a2, a2, 7
  j 1f
  .rept 4
  nop
  .endr
1:
  ret
