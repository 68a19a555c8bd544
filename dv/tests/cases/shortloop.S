# Short loops at every parcel of a 32-byte window

#include "prog.h"

#define ITERATIONS PICK(128, 12)

# Loop of length instructions starting at a parcel, mixing 16- and 32-bit steps
.macro short_loop parcel, length
  li a5, ITERATIONS
  li t0, ITERATIONS
  at_parcel \parcel
1:
  .set step, 0
  .rept \length - 2
    .if step % 2
      .option norvc
      addi s1, s1, 1
      .option rvc
    .else
      c.addi s1, 1
    .endif
    .set step, step + 1
  .endr
  .if \length % 2
    .option norvc
    addi t0, t0, -1
    bne t0, zero, 1b
    .option rvc
  .else
    c.addi a5, -1
    c.bnez a5, 1b
  .endif
.endm

# Loops of 3 to 8 instructions at one parcel
.macro loops_at parcel
  .irp length, 3, 4, 5, 6, 7, 8
    short_loop \parcel, \length
  .endr
.endm

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd s1, 0(sp)
  li s1, 0

  .irp parcel, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
    loops_at \parcel
  .endr

  # Compare the step count with 16 parcels of 21 steps per iteration
  li t0, ITERATIONS * 16 * 21
  li a0, 0
  beq s1, t0, 1f
  li a0, 1
1:
  ld ra, 8(sp)
  ld s1, 0(sp)
  addi sp, sp, 16
  ret
