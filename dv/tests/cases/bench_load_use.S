// Load-to-use microbenchmark: a chain of 1024 dependent loads (each load's address is the
// previous load's value) around a 64-entry pointer ring in one 512-byte block, L1-resident
// after a warm-up pass. Between report marks 0 and 1 the chain runs unrolled 16 times per loop
// iteration; the loop counter and branch are independent of the chain. Cycles between the
// marks divided by 1024 is the load-to-use latency in cycles.
#include "elm_test.h"
  TEST_BEGIN
  mv s7, ra
  // Build the ring: ring[i] = &ring[(i + 5) mod 64] (5 is coprime with 64: one cycle).
  la s0, ring
  li s1, 0
1:
  addi s2, s1, 5
  andi s2, s2, 63
  slli s2, s2, 3
  add s2, s2, s0
  slli s3, s1, 3
  add s3, s3, s0
  sd s2, 0(s3)
  addi s1, s1, 1
  li s3, 64
  bne s1, s3, 1b
  // Warm-up: one pass around the ring.
  mv s4, s0
  li s1, 64
2:
  ld s4, 0(s4)
  addi s1, s1, -1
  bnez s1, 2b
  li a0, 0
  call elm_mark
  li s1, 64
3:
  .rept 16
  ld s4, 0(s4)
  .endr
  addi s1, s1, -1
  bnez s1, 3b
  li a0, 1
  call elm_mark
  // 1024 = 16 * 64 steps of 5: back at the start.
  bne s4, s0, 90f
  mv ra, s7
  TEST_PASS
90:
  TEST_FAIL 1

  .data
  .align 9
ring:
  .space 512
