# Short loops resident in the micro-BTB, run many times

#include "prog.h"

#define PASSES PICK(120, 6)

# Loop of length instructions and trip iterations starting at a parcel, mixing 16- and 32-bit
# steps, each step adding one to s1
.macro resident_loop parcel, length, trip
  li t0, \trip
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
  addi t0, t0, -1
  bne t0, zero, 1b
  addi s2, s2, \trip * (\length - 2)
.endm

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s1, 16(sp)
  sd s2, 8(sp)
  sd s3, 0(sp)
  li s1, 0
  li s2, 0
  li s3, PASSES

  # Run eight loops of fixed trip counts on every pass, so the loop predictor learns each exit
outer:
  resident_loop 0, 4, 61
  resident_loop 3, 5, 47
  resident_loop 6, 6, 90
  resident_loop 9, 7, 35
  resident_loop 12, 8, 52
  resident_loop 15, 6, 73
  resident_loop 2, 8, 44
  resident_loop 7, 5, 66
  addi s3, s3, -1
  bne s3, zero, outer

  # Compare the step count with the count each loop expects
  li a0, 0
  beq s1, s2, 1f
  li a0, 1
1:
  ld ra, 24(sp)
  ld s1, 16(sp)
  ld s2, 8(sp)
  ld s3, 0(sp)
  addi sp, sp, 32
  ret
