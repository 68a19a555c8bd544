# fence.i between runs of a locked loop

#include "prog.h"

#define PASSES PICK(200, 24)
# Keep the trip count long, so that the next run is still replaying when the fence.i commits
#define TRIP 100
#define STEPS 5

  .option norelax
  .text
  .globl main
main:
  li a0, 0
  li a1, 0
  li a2, 0
  li a4, PASSES

  # Run the one-block loop with the same trip count every pass
  at_parcel 0
  .option norvc
outer:
  li t0, TRIP
1:
  .set step, 0
  .rept STEPS
    .if step % 2 == 0
      addi a1, a1, 1
    .else
      addi a2, a2, 2
    .endif
    .set step, step + 1
  .endr
  addi t0, t0, -1
  bne t0, zero, 1b

  # Keep every conditional branch of the pass ahead of the fence.i in its block. A branch after
  # it would only be trained in the block that the fence.i flush restarts, so the block fetched
  # ahead of the flush would mispredict it on every pass and hold a back-end redirect pending.
  addi a4, a4, -1
  beq a4, zero, 2f
  fence.i
  j outer
  .option rvc

  # Check the sums of every pass
2:
  li t1, PASSES * TRIP * ((STEPS + 1) / 2)
  bne a1, t1, fail
  li t1, PASSES * TRIP * 2 * (STEPS / 2)
  bne a2, t1, fail
  ret
fail:
  li a0, 1
  ret
