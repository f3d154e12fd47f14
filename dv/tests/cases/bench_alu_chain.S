// Back-to-back ALU microbenchmark: a chain of 1024 dependent ADDs (each reads the previous one's
// result), unrolled 16 times per loop iteration; the loop counter and branch are independent of
// the chain. Cycles between report marks 0 and 1 divided by 1024 is the issue distance of two
// dependent single-cycle ALU instructions: 1 when they issue in consecutive cycles.
#include "elm_test.h"
  TEST_BEGIN
  mv s7, ra
  li s4, 0
  li s5, 3
  // Warm-up: the loop body in the I-cache.
  li s1, 2
1:
  .rept 16
  add s4, s4, s5
  .endr
  addi s1, s1, -1
  bnez s1, 1b
  li s4, 0
  li a0, 0
  call elm_mark
  li s1, 64
2:
  .rept 16
  add s4, s4, s5
  .endr
  addi s1, s1, -1
  bnez s1, 2b
  li a0, 1
  call elm_mark
  // 1024 additions of 3.
  CHECK s4, 3072, 1
  mv ra, s7
  TEST_PASS
