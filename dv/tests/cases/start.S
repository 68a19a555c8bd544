# Start code for the test programs

  .section .text.start, "ax"
  .globl _start
_start:
  # Set up gp and the stack
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, __stack_top

  # Clear bss
  la t0, __bss_start
  la t1, __bss_end
  bgeu t0, t1, 2f
1:
  sd zero, 0(t0)
  addi t0, t0, 8
  bltu t0, t1, 1b
2:

  # Run the program and exit with its result
  call main
  li a7, 93
  ecall
