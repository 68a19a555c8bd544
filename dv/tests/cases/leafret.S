# Calls of one-block leaf functions and returns straight into returns

#include "prog.h"

#define REPS PICK(20000, 1500)
#define EXPECTED (REPS * (1 + 2 + 4))

  .option norelax
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  li s0, REPS
  li s1, 0

  # Call the two leaves in turn, then a chain three deep that unwinds return into return
pass:
  jal ra, leaf_one
  jal ra, leaf_two
  jal ra, outer
  addi s0, s0, -1
  bne s0, zero, pass

  # Compare the count with the expected one
  li t0, EXPECTED
  bne s1, t0, fail
  li a0, 0
  j done

fail:
  li a0, 1
done:
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  addi sp, sp, 32
  ret

# Leaves of one block each
leaf_one:
  addi s1, s1, 1
  ret

leaf_two:
  addi s1, s1, 1
  addi s1, s1, 1
  ret

# Chain whose return points each hold a return, so the third return is predicted while the two
# before it have not reached S3
outer:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, middle
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

middle:
  addi sp, sp, -16
  sd ra, 0(sp)
  jal ra, inner
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

inner:
  addi s1, s1, 4
  ret
