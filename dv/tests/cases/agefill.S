# Branches that only the longest tagged table predicts, more of them than it holds

#include "prog.h"

#define ROUNDS PICK(12000, 6000)
#define SOURCES 4
#define FILL 132

  .option norelax
  .text
  .globl main
main:
  li a0, 0
  li a1, 0
  li a2, 0
  li a4, ROUNDS
  li t3, 2463534242

round:
  # Draw a random word (xorshift32)
  slli t4, t3, 13
  xor t3, t3, t4
  slliw t3, t3, 0
  srliw t4, t3, 17
  xor t3, t3, t4
  slli t4, t3, 5
  xor t3, t3, t4
  slliw t3, t3, 0
  mv t2, t3

  # Branch on four random bits
  .set bit, 0
  .rept SOURCES
  andi t1, t2, 1 << bit
  beqz t1, 1f
  addi a1, a1, 1
1:
  .set bit, bit + 1
  .endr

  # Push FILL history bits that never change
  # A copy below then finds its source between 128 and 256 bits back, so only the 256-bit table
  # can predict it. The four sources of this round and the copies of the last round give each
  # copy 256 contexts, and the 1,024 contexts of the four copies overfill that table, so its
  # allocations keep failing and the aging count grows.
  li t5, FILL
1:
  addi t5, t5, -1
  bnez t5, 1b

  # Branch on the same four bits again
  .set bit, 0
  .rept SOURCES
  andi t1, t2, 1 << bit
  beqz t1, 1f
  addi a2, a2, 1
1:
  .set bit, bit + 1
  .endr

  addi a4, a4, -1
  bnez a4, round

  # Check that both groups took the same branches
  sub a0, a1, a2
  snez a0, a0
  ret
