// AMOs behind stores that miss (release order of RVWMO, performed at the ROB head): each loop
// iteration stores to a line not yet in the cache and then performs an AMO, first on another
// line (a counter that hits), then on the next doubleword of the stored line. The head
// sequencer must wait until the store is written (its refill ends) before it requests the AMO's
// read-write window and sends the AMO's read; the testbench's +lsu_case=amo_store_wait requires
// cycles in which an AMO waited only for such a store. Values are checked here and against Spike.
#include "elm_test.h"

  TEST_BEGIN
  la s0, counter
  la s1, lines
  ld t0, 0(s0)  // the counter's line in the cache before the loop
  li s2, 1
  li s3, 0
  li s6, 48
1:
  sd s6, 0(s1)  // misses: a new line each iteration
  amoadd.d s4, s2, (s0)
  sd s6, 64(s1)  // misses too
  addi t1, s1, 72
  amoswap.d s5, s6, (t1)  // the same line as the store before it
  add s3, s3, s4
  add s3, s3, s5
  addi s1, s1, 128
  addi s6, s6, -1
  bnez s6, 1b
  // 48 iterations: the counter gains 1 per iteration and its old values sum to 0 + ... + 47;
  // each swap reads the zero the line held before.
  ld s4, 0(s0)
  CHECK s4, 48, 1
  CHECK s3, 1128, 2
  // Every stored and swapped doubleword holds its iteration's count (48 down to 1).
  la s1, lines
  li s6, 48
  li s3, 0
2:
  ld t0, 0(s1)
  ld t1, 64(s1)
  ld t2, 72(s1)
  add s3, s3, t0
  add s3, s3, t1
  add s3, s3, t2
  addi s1, s1, 128
  addi s6, s6, -1
  bnez s6, 2b
  CHECK s3, 3528, 3
  TEST_PASS

  .data
  .align 6
counter:
  .dword 0
  .align 6
lines:
  .zero 6144
