# Partial-tag false hit on a block whose last parcel starts a 32-bit instruction

#include "prog.h"

#define REPS PICK(2000, 200)
#define EXPECTED (REPS * (1 + 16 + 256))

# The two blocks differ in address bits 1, 10 and 22 only. Bits 1 and 10 cancel in the BTB set
# hash and bits 10 and 22 in the tag, so the blocks fall in one set and carry one tag. The trained
# block ends in a 16-bit jump at parcel 15, and the aliased block, which hits its entry, holds the
# first half of a 32-bit instruction there. The trained block sits 0x200 above a 16 KiB boundary,
# where its set differs from the sets of the loop's own blocks, and the aliased block 4 MiB higher,
# beyond the reach of a JAL, so it is entered and left through indirect jumps.
#define ALIAS_DISTANCE 0x400402
#define TRAINED_OFFSET 0x200

  .option norelax
  .text
  .globl main
main:
  # Check the layout before anything else
  la t0, trained
  li t1, 0x3fff
  and t1, t0, t1
  li t2, TRAINED_OFFSET
  bne t1, t2, fail
  la t1, aliased
  sub t1, t1, t0
  li t2, ALIAS_DISTANCE
  bne t1, t2, fail
  la t1, trained_jump
  sub t1, t1, t0
  li t2, 30
  bne t1, t2, fail
  la t1, aliased_straddle
  la t0, aliased
  sub t1, t1, t0
  bne t1, t2, fail

  li s0, REPS
  li s1, 0

  # Run the trained block, then the aliased one
pass:
  j trained
trained_back:
  la t1, aliased
  jr t1
aliased_back:
  addi s0, s0, -1
  bne s0, zero, pass

  # Check the sum
  li t0, EXPECTED
  bne s1, t0, fail
  li a0, 0
  ret

fail:
  li a0, 1
  ret

  # Trained block: fourteen parcels of 32-bit instructions, a 16-bit nop, and a 16-bit jump
  .balign 16384
  .skip TRAINED_OFFSET
trained:
  .option norvc
  addi s1, s1, 1
  .rept 6
  nop
  .endr
  .option rvc
  c.nop
trained_jump:
  c.j trained_exit
  .option norvc
  .rept 8
  nop
  .endr
trained_exit:
  j trained_back

  # Aliased block: the same fourteen parcels and 16-bit nop, then a 32-bit add at parcel 15
  .org trained + ALIAS_DISTANCE
aliased:
  .option norvc
  addi s1, s1, 16
  .rept 6
  nop
  .endr
  .option rvc
  c.nop
  .option norvc
aliased_straddle:
  addi s1, s1, 256
  la t1, aliased_back
  jr t1
  .option rvc
