# Fetch blocks and 32-bit instructions that cross a page boundary

#include "prog.h"

#define REPS PICK(200, 40)
#define EXPECTED (REPS * (8 + 16 + 16 + 4 + 256))

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd s0, 0(sp)

  # Check the layout before anything else, because the tests unmap pages 0x13000 and 0x15000
  la t6, cross_wide
  li t5, 0x12ffe
  bne t6, t5, fail
  la t6, page_start
  li t5, 0x15000
  bne t6, t5, fail

  li s0, REPS
  li s1, 0
pass:
  # Alternate the order, so that either entry can be the first to touch the page
  andi t0, s0, 1
  bne t0, zero, 1f

  # Enter at the window start, so the wide instruction straddles into the next block
  jal ra, enter_window

  # Enter mid-window, so the wide instruction crosses the page inside its block
  jal ra, enter_middle
  j 2f
1:
  jal ra, enter_middle
  jal ra, enter_window
2:

  # Enter before a page whose first instruction starts the page
  jal ra, enter_narrow

  addi s0, s0, -1
  bne s0, zero, pass

  # Compare the count with the expected one
  li t0, EXPECTED
  li a0, 0
  beq s1, t0, done
fail:
  li a0, 1
done:
  ld ra, 8(sp)
  ld s0, 0(sp)
  addi sp, sp, 16
  ret

# Window that ends in a 32-bit instruction across a page boundary
  .balign 4096
  .skip 4096 - 32
  .option rvc
enter_window:
  .rept 8
  c.addi s1, 1
  .endr
enter_middle:
  .rept 7
  c.nop
  .endr
  .option norvc
cross_wide:
  addi s1, s1, 16
  .option rvc
  c.jr ra

# Window whose last instruction before the return starts a page
  .balign 4096
  .skip 4096 - 8
  .option rvc
enter_narrow:
  .rept 4
  c.addi s1, 1
  .endr
  .option norvc
page_start:
  addi s1, s1, 256
  .option rvc
  c.jr ra
