# One-block loop run with random trip counts

#include "prog.h"

#define REPS PICK(20000, 800)

# The loop branch exits after 1 to 32 iterations, drawn by xorshift32 for each run, so the tagged
# tables miss many exits. Each such miss allocates the loop entry again after a clear of the loop
# predictor, and every iteration that follows trains it at retire.

  .option norelax
  .text
  .globl main
main:
  li s0, REPS
  li s1, 0x2545f491
  li a1, 0
  li a2, 0

  # Draw the trip count of the next run
pass:
  slliw t1, s1, 13
  xor s1, s1, t1
  srliw t1, s1, 17
  xor s1, s1, t1
  slliw t1, s1, 5
  xor s1, s1, t1
  andi t0, s1, 31
  addi t0, t0, 1
  add a2, a2, t0

  # Run the loop in a block of its own
  .option norvc
  at_parcel 0
loop:
  addi a1, a1, 1
  addi t0, t0, -1
  bne t0, zero, loop
  .option rvc

  addi s0, s0, -1
  bne s0, zero, pass

  # Compare the iterations run with those drawn
  li a0, 0
  beq a1, a2, 1f
  li a0, 1
1:
  ret
