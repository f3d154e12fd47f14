// Acquire ordering of AMOs and LR (RVWMO): each loop iteration performs an aq AMO (and an aq
// LR with its SC) on one line and then loads four doublewords of another line, whose base
// registers are ready, so the loads could issue the cycle after the AMO. The testbench's
// +amo_order check (elm_tb_perf) counts loads that return data before an older LR or AMO is
// performed and requires none, and requires loads that follow an LR or AMO closely (the
// pattern happened). Values are checked here and against Spike.
#include "elm_test.h"

  TEST_BEGIN
  la s0, counter
  la s1, table
  // Both lines in the cache before the loop.
  ld t0, 0(s0)
  ld t0, 0(s1)
  li s2, 1
  li s3, 0
  li s6, 40
1:
  amoadd.d.aq s4, s2, (s0)
  ld t0, 0(s1)
  ld t1, 8(s1)
  ld t2, 16(s1)
  ld t3, 24(s1)
  add s3, s3, t0
  add s3, s3, t1
  add s3, s3, t2
  add s3, s3, t3
  lr.d.aq s5, (s0)
  ld t0, 32(s1)
  ld t1, 40(s1)
  addi s5, s5, 2
  sc.d s7, s5, (s0)
  bnez s7, 90f
  add s3, s3, t0
  add s3, s3, t1
  addi s6, s6, -1
  bnez s6, 1b
  // 40 iterations: the counter gains 3 per iteration; the table sums to 21 per iteration.
  ld s4, 0(s0)
  CHECK s4, 120, 1
  CHECK s3, 840, 2
  TEST_PASS
90:
  TEST_FAIL 99

  .data
  .align 6
counter:
  .dword 0
  .align 6
table:
  .dword 1, 2, 3, 4, 5, 6, 7, 8
