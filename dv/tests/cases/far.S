# Calls, returns, jumps and branches between far code regions

#include "prog.h"

#define REPS PICK(210, 42)
#define SEED 0x9e3779b97f4a7c15

# Loop across each edge
#define EDGE_COUNT 6
#define EDGE_INNER 3
#define EDGE_LEAF 64

# Weight and argument shift of each bit counter
#define R0_WEIGHT 1
#define R0_SHIFT 0
#define MID_WEIGHT 2
#define MID_SHIFT 3
#define R1_WEIGHT 4
#define R1_SHIFT 6
#define R2_WEIGHT 8
#define R2_SHIFT 9
#define R3_WEIGHT 16
#define R3_SHIFT 12
#define R4_WEIGHT 32
#define R4_SHIFT 15
#define R4_CHAIN_WEIGHT 100
#define R2_CHAIN_WEIGHT 200

# Weight and argument bit of each jump handler
#define R0_HOP_WEIGHT 3
#define R0_HOP_BIT 0
#define MID_HOP_WEIGHT 5
#define MID_HOP_BIT 1
#define R1_HOP_WEIGHT 7
#define R1_HOP_BIT 2
#define R2_HOP_WEIGHT 11
#define R2_HOP_BIT 3
#define R3_HOP_WEIGHT 13
#define R3_HOP_BIT 4
#define R4_HOP_WEIGHT 17
#define R4_HOP_BIT 5
#define R2_RELAY_WEIGHT 40
#define R4_RELAY_WEIGHT 50

  .option norelax
  .option norvc

# Branch to fail unless a label sits at an address
.macro expect_address label, address
  la t6, \label
  li t5, \address
  bne t6, t5, fail
.endm

# Branch to fail unless a label sits in a 2 MiB region
.macro expect_region label, region
  la t6, \label
  srli t6, t6, 21
  li t5, \region
  bne t6, t5, fail
.endm

# Count the set bits of a byte without branches
.macro popcount value, scratch
  srli \scratch, \value, 1
  andi \scratch, \scratch, 0x55
  sub \value, \value, \scratch
  srli \scratch, \value, 2
  andi \scratch, \scratch, 0x33
  andi \value, \value, 0x33
  add \value, \value, \scratch
  srli \scratch, \value, 4
  add \value, \value, \scratch
  andi \value, \value, 0x0f
.endm

# Call a table entry picked by random bits, and check its result
.macro call_through position
  srli s8, s3, \position
  andi t0, s8, 7
  srli a0, s8, 3
  slli t1, t0, 3
  add t1, s4, t1
  ld a5, 0(t1)
  slli t1, t0, 4
  add t1, s5, t1
  ld t2, 0(t1)
  ld t3, 8(t1)
  add s2, s2, t2
  srl t4, a0, t3
  andi t4, t4, 0xff
  popcount t4, t5
  add s2, s2, t4
  jalr ra, 0(a5)
  bne s1, s2, fail
.endm

# Jump to a handler picked by random bits, and check its result when it jumps back
.macro jump_through position
  srli s8, s3, \position
  andi t0, s8, 7
  srli a0, s8, 3
  slli t1, t0, 3
  add t1, s6, t1
  ld a5, 0(t1)
  slli t1, t0, 5
  add t1, s7, t1
  ld t2, 0(t1)
  ld t3, 8(t1)
  ld t4, 16(t1)
  srl t5, a0, t4
  andi t5, t5, 1
  addi t5, t5, 1
  mul t5, t5, t3
  add s2, s2, t2
  add s2, s2, t5
  la s10, 1f
  jalr zero, 0(a5)
1:
  bne s1, s2, fail
.endm

# Add a weight and the set bits of one argument byte, one branch per bit
.macro counter name, weight, shift
\name:
  srli a3, a0, \shift
  andi a3, a3, 0xff
  addi s1, s1, \weight
1:
  beq a3, zero, 3f
  andi a4, a3, 1
  beq a4, zero, 2f
  addi s1, s1, 1
2:
  srli a3, a3, 1
  jal zero, 1b
3:
  jalr zero, 0(ra)
.endm

# Add a weight, twice when an argument bit is set, and jump back through s10
.macro hop name, weight, bit
\name:
  addi s1, s1, \weight
  srli a3, a0, \bit
  andi a3, a3, 1
  beq a3, zero, 1f
  addi s1, s1, \weight
1:
  jalr zero, 0(s10)
.endm

# Run code across the edge at a section offset, with 32-bit or compressed branches
.macro edge_code name, edge, narrow
  # Place the entry, a leaf and the exit below the edge
  .org \edge - 0x100
\name\()_run:
  addi sp, sp, -16
  sd ra, 8(sp)
  li a2, EDGE_COUNT
  jal zero, \name\()_above
\name\()_leaf:
  addi s1, s1, EDGE_LEAF
  jalr zero, 0(ra)
\name\()_back:
  ld ra, 8(sp)
  addi sp, sp, 16
  jalr zero, 0(ra)

  # Branch both ways across the edge, with an inner loop that straddles it.
  # The offsets start blocks on both sides of the edge, so that a branch and its target
  # each fall on the side of their block start or on the other side.
  .option push
  .if \narrow
  .org \edge - 0x10
  .option rvc
\name\()_outer:
  c.addi s1, 1
  c.mv a3, a2
  c.andi a3, 1
  c.beqz a3, \name\()_even
  c.li a4, EDGE_INNER
\name\()_inner:
  c.addi s1, 2
  c.addi a4, -1
  .option norvc
  bne a4, zero, \name\()_inner
  .option rvc
  c.mv a3, a2
  c.andi a3, 2
  c.bnez a3, \name\()_next
  c.add s1, a2
\name\()_even:
  c.addi s1, 8
\name\()_next:
  c.addi a2, -1
  c.bnez a2, \name\()_outer
  c.j \name\()_back
  .else
  .org \edge - 0x18
  .option norvc
\name\()_outer:
  addi s1, s1, 1
  andi a3, a2, 1
  beq a3, zero, \name\()_even
  addi a4, zero, EDGE_INNER
\name\()_inner:
  addi s1, s1, 2
  addi a4, a4, -1
  bne a4, zero, \name\()_inner
  andi a3, a2, 2
  bne a3, zero, \name\()_next
  add s1, s1, a2
\name\()_even:
  addi s1, s1, 8
\name\()_next:
  addi a2, a2, -1
  bne a2, zero, \name\()_outer
  jal zero, \name\()_back
  .endif
  .option pop

  # Call the leaf and jump back down from above the edge
  .org \edge + 0x100
\name\()_above:
  jal ra, \name\()_leaf
  jal zero, \name\()_outer
.endm

# Sum one pass of an edge loop as its branches decide it
  .set edge_sum, EDGE_LEAF
  .set edge_value, EDGE_COUNT
  .rept EDGE_COUNT
  .set edge_sum, edge_sum + 1
  .if edge_value & 1
  .set edge_sum, edge_sum + 2 * EDGE_INNER
  .if (edge_value & 2) == 0
  .set edge_sum, edge_sum + edge_value + 8
  .endif
  .else
  .set edge_sum, edge_sum + 8
  .endif
  .set edge_value, edge_value - 1
  .endr

  .text
  .globl main
main:
  addi sp, sp, -96
  sd ra, 88(sp)
  sd s0, 80(sp)
  sd s1, 72(sp)
  sd s2, 64(sp)
  sd s3, 56(sp)
  sd s4, 48(sp)
  sd s5, 40(sp)
  sd s6, 32(sp)
  sd s7, 24(sp)
  sd s8, 16(sp)
  sd s10, 8(sp)

  # Check the layout before anything else
  expect_address mid_outer, 0x100000 - 0x18
  expect_address far1_outer, 0x400000 - 0x18
  expect_address far2_outer, 0x800000 - 0x10
  expect_address far2_inner, 0x800000 - 0x06
  expect_region r0_count, 0
  expect_region mid_count, 0
  expect_region r1_count, 1
  expect_region far1_run, 1
  expect_region r2_count, 2
  expect_region far1_above, 2
  expect_region r3_count, 3
  expect_region far2_run, 3
  expect_region r4_count, 4
  expect_region far2_above, 4

  li s0, REPS
  li s1, 0
  li s2, 0
  li s3, SEED
  la s4, call_table
  la s5, call_info
  la s6, jump_table
  la s7, jump_info
pass:
  # Advance the random state (xorshift64)
  slli t0, s3, 13
  xor s3, s3, t0
  srli t0, s3, 7
  xor s3, s3, t0
  slli t0, s3, 17
  xor s3, s3, t0

  # Call and jump through the tables
  call_through 0
  call_through 11
  jump_through 22
  jump_through 33

  # Cross each edge, the nearest by a direct call
  jal ra, mid_run
  call far1_run
  call far2_run
  li t0, 3 * edge_sum
  add s2, s2, t0
  bne s1, s2, fail

  addi s0, s0, -1
  bne s0, zero, pass
  li a0, 0
  j done

  # Stop at the first sum that differs from the expected one
fail:
  li a0, 1
done:
  ld ra, 88(sp)
  ld s0, 80(sp)
  ld s1, 72(sp)
  ld s2, 64(sp)
  ld s3, 56(sp)
  ld s4, 48(sp)
  ld s5, 40(sp)
  ld s6, 32(sp)
  ld s7, 24(sp)
  ld s8, 16(sp)
  ld s10, 8(sp)
  addi sp, sp, 96
  jalr zero, 0(ra)

# Region 0 near the entry
  counter r0_count, R0_WEIGHT, R0_SHIFT
  hop r0_hop, R0_HOP_WEIGHT, R0_HOP_BIT

# Region 0 across bit 20
  .section .text.mid, "ax"
  edge_code mid, 0x1000, 0
  counter mid_count, MID_WEIGHT, MID_SHIFT
  hop mid_hop, MID_HOP_WEIGHT, MID_HOP_BIT

# Regions 1 and 2 with 32-bit instructions only
  .section .text.far1, "ax"
  counter r1_count, R1_WEIGHT, R1_SHIFT
  hop r1_hop, R1_HOP_WEIGHT, R1_HOP_BIT
  edge_code far1, 0x1000, 0
  counter r2_count, R2_WEIGHT, R2_SHIFT
  hop r2_hop, R2_HOP_WEIGHT, R2_HOP_BIT

  # Call from region 2 to region 4
r2_chain:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi s1, s1, R2_CHAIN_WEIGHT
  call r4_count
  ld ra, 8(sp)
  addi sp, sp, 16
  jalr zero, 0(ra)

  # Jump on from region 2 to a handler in region 4
r2_relay:
  addi s1, s1, R2_RELAY_WEIGHT
  la a5, r4_hop
  jalr zero, 0(a5)

# Regions 3 and 4 with compressed instructions where they fit
  .section .text.far2, "ax"
  .option rvc
  counter r3_count, R3_WEIGHT, R3_SHIFT
  hop r3_hop, R3_HOP_WEIGHT, R3_HOP_BIT
  edge_code far2, 0x1000, 1
  counter r4_count, R4_WEIGHT, R4_SHIFT
  hop r4_hop, R4_HOP_WEIGHT, R4_HOP_BIT

  # Call from region 4 to region 1
r4_chain:
  addi sp, sp, -16
  sd ra, 8(sp)
  addi s1, s1, R4_CHAIN_WEIGHT
  call r1_count
  ld ra, 8(sp)
  addi sp, sp, 16
  jalr zero, 0(ra)

  # Jump on from region 4 to a handler in region 1
r4_relay:
  addi s1, s1, R4_RELAY_WEIGHT
  la a5, r1_hop
  jalr zero, 0(a5)

# Targets and expected results of the table entries
  .section .rodata
  .balign 8
call_table:
  .dword r0_count, mid_count, r1_count, r2_count, r3_count, r4_count, r4_chain, r2_chain
call_info:
  .dword R0_WEIGHT, R0_SHIFT
  .dword MID_WEIGHT, MID_SHIFT
  .dword R1_WEIGHT, R1_SHIFT
  .dword R2_WEIGHT, R2_SHIFT
  .dword R3_WEIGHT, R3_SHIFT
  .dword R4_WEIGHT, R4_SHIFT
  .dword R4_CHAIN_WEIGHT + R1_WEIGHT, R1_SHIFT
  .dword R2_CHAIN_WEIGHT + R4_WEIGHT, R4_SHIFT
jump_table:
  .dword r0_hop, mid_hop, r1_hop, r2_hop, r3_hop, r4_hop, r2_relay, r4_relay
jump_info:
  .dword 0, R0_HOP_WEIGHT, R0_HOP_BIT, 0
  .dword 0, MID_HOP_WEIGHT, MID_HOP_BIT, 0
  .dword 0, R1_HOP_WEIGHT, R1_HOP_BIT, 0
  .dword 0, R2_HOP_WEIGHT, R2_HOP_BIT, 0
  .dword 0, R3_HOP_WEIGHT, R3_HOP_BIT, 0
  .dword 0, R4_HOP_WEIGHT, R4_HOP_BIT, 0
  .dword R2_RELAY_WEIGHT, R4_HOP_WEIGHT, R4_HOP_BIT, 0
  .dword R4_RELAY_WEIGHT, R1_HOP_WEIGHT, R1_HOP_BIT, 0
