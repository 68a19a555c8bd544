# Counted loop of 33 32-bit instructions (66 parcels, 5 blocks) in a called function

#include "prog.h"

#define PASSES PICK(120, 30)
#define TRIP 60
#define LENGTH 33

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd s0, 0(sp)
  li s0, PASSES
  li a1, 0
  li a2, 0

  # Call the loop with the same trip count on every pass, so the loop predictor learns its exit
outer:
  li a0, TRIP
  call body
  addi s0, s0, -1
  bne s0, zero, outer

  # Check the step counts of every pass
  li t1, PASSES * TRIP * ((LENGTH - 1) / 2)
  bne a1, t1, fail
  li t1, PASSES * TRIP * ((LENGTH - 2) / 2)
  bne a2, t1, fail
  li a0, 0
  j done
fail:
  li a0, 1
done:
  ld ra, 8(sp)
  ld s0, 0(sp)
  addi sp, sp, 16
  ret

# Start the body at a fresh window and close it with its only branch
body:
  at_parcel 0
  .option norvc
1:
  .set step, 0
  .rept LENGTH - 2
    .if step % 2
      addi a2, a2, 1
    .else
      addi a1, a1, 1
    .endif
    .set step, step + 1
  .endr
  addi a0, a0, -1
  bne a0, zero, 1b
  .option rvc
  ret
