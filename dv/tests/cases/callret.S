# Calls and returns within one 32-byte window

#include "prog.h"

#define REPS PICK(500, 50)
#define EXPECTED (REPS * (1 + 2 + 4 + 8 + 16 + 15))

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s4, 0(sp)

  # Check the layout before anything else
  expect_offset call_then_return, 0
  expect_offset return_then_call, 0
  expect_offset indirect_pair, 0
  expect_offset wide_pair, 0
  expect_offset swap_pair, 0

  li s0, REPS
  li s1, 0
  la s4, indirect_leaf
pass:
  jal ra, call_then_return
  jal ra, return_caller
  jal ra, indirect_pair
  jal ra, wide_pair
  jal ra, swap_pair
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
  ld s4, 0(sp)
  addi sp, sp, 32
  ret

# Call out and return, both in the window
  .option rvc
  .balign 32
call_then_return:
  c.mv s3, ra
  .option norvc
  jal ra, far_leaf
  .option rvc
  c.mv ra, s3
  c.jr ra

# Return from a leaf placed before its call in the same window
  .balign 32
return_then_call:
  c.addi s1, 2
  c.jr ra
return_caller:
  c.mv s3, ra
  .option norvc
  jal ra, return_then_call
  .option rvc
  c.mv ra, s3
  c.jr ra

# Call indirectly to a leaf later in the same window
  .balign 32
indirect_pair:
  c.mv s3, ra
  c.jalr s4
  c.mv ra, s3
  c.jr ra
indirect_leaf:
  c.addi s1, 4
  c.jr ra

# Call and return with 32-bit jumps only
  .balign 32
wide_pair:
  .option norvc
  addi s3, ra, 0
  jal ra, wide_leaf
  addi ra, s3, 0
  jalr zero, 0(ra)
wide_leaf:
  addi s1, s1, 8
  jalr zero, 0(ra)

# Return to the caller and push a continuation with one jalr
  .option rvc
  .balign 32
swap_pair:
  c.mv s3, ra
  .option norvc
  jal ra, swap_leaf
  jalr zero, 0(t0)
swap_done:
  .option rvc
  c.mv ra, s3
  c.jr ra
swap_leaf:
  c.addi s1, 16
  .option norvc
  jalr t0, 0(ra)
  .option rvc
  c.addi s1, 15
  c.j swap_done

# Leaf in another window
  .balign 32
far_leaf:
  c.addi s1, 1
  c.jr ra
