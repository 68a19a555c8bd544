# System calls at the end of a 32-byte window

#include "prog.h"

#define REPS PICK(300, 60)
#define SYS_GETPID 172
#define SYS_GETPPID 173
#define SYS_GETTID 178

  .option norelax
  .text
  .globl main
main:
  addi sp, sp, -32
  sd ra, 24(sp)
  sd s0, 16(sp)
  sd s1, 8(sp)
  sd s2, 0(sp)

  # Check the layout before anything else
  expect_offset ecall_getpid, 28
  expect_offset ecall_gettid, 28
  expect_offset ecall_getppid, 30

  li s0, REPS
pass:
  # Ask for the process ID from the end of a window
  li a7, SYS_GETPID
  at_parcel 14
  .option norvc
ecall_getpid:
  ecall
  mv s1, a0

  # Ask for the thread ID, which equals the process ID here
  li a7, SYS_GETTID
  at_parcel 14
  .option norvc
ecall_gettid:
  ecall
  mv s2, a0
  bne s1, s2, fail
  blez s1, fail

  # Ask for the parent process ID from a straddling ecall
  li a7, SYS_GETPPID
  at_parcel 15
  .option norvc
ecall_getppid:
  ecall
  beq a0, s1, fail

  addi s0, s0, -1
  bne s0, zero, pass
  li a0, 0
  j done

fail:
  li a0, 1
done:
  ld ra, 24(sp)
  ld s0, 16(sp)
  ld s1, 8(sp)
  ld s2, 0(sp)
  addi sp, sp, 32
  ret
