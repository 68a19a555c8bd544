# Jumps that miss the BTB, each followed in address order by a counted loop

#include "prog.h"

#define REPS PICK(6000, 500)
#define BASE 0x30000
#define EXPECTED (REPS * (2 + 3 + 4 + 5 + 6 + 7))

# The entry blocks of six functions lie in BTB set 297, each with a tag of its own, so called in
# turn they keep evicting one another from the four ways. The blocks behind them lie in other
# sets, each in its own. Each entry block is a jump that the BTB seldom holds, so predecode
# redirects it, while the prediction has gone on past the jump into the loop right behind it.
# The loop branch of function d is taken d times, so the S3 override at its exit comes at a
# different distance behind the jump in each function, and some of them meet the decode redirect.

.macro function d, offset
  .org origin + \offset
entry\d:
  jal x0, setup\d
  .rept 7
  nop
  .endr
loop\d:
  addi a1, a1, 1
  addi t0, t0, -1
  bne t0, zero, loop\d
  ret
setup\d:
  li t0, \d + 1
  jal x0, loop\d
.endm

  .option norelax
  .option norvc
  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 8(sp)
  sd s0, 0(sp)

  # Check the layout
  .irp d, 1, 2, 3, 4, 5, 6
  la t1, entry\d
  la t2, offset\d
  ld t2, 0(t2)
  li t3, BASE
  add t2, t2, t3
  bne t1, t2, fail
  .endr

  # Call the six functions in turn
  li s0, REPS
  li a1, 0
pass:
  .irp d, 1, 2, 3, 4, 5, 6
  jal ra, entry\d
  .endr
  addi s0, s0, -1
  bne s0, zero, pass

  # Compare the count of loop iterations
  li t1, EXPECTED
  bne a1, t1, fail
  li a0, 0
  j done

fail:
  li a0, 1
done:
  ld ra, 8(sp)
  ld s0, 0(sp)
  addi sp, sp, 16
  ret

  # Place the functions from a 64 KiB boundary
  .balign 0x10000
origin:
  function 1, 0x07d0
  function 2, 0x4ff4
  function 3, 0x5ffc
  function 4, 0x67e0
  function 5, 0x7fec
  function 6, 0xc7b0

  # Offsets of the entry blocks from BASE
  .section .rodata
  .balign 8
offset1: .dword 0x07d0
offset2: .dword 0x4ff4
offset3: .dword 0x5ffc
offset4: .dword 0x67e0
offset5: .dword 0x7fec
offset6: .dword 0xc7b0
