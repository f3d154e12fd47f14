// FMA-to-dependent microbenchmark: a chain of 1024 dependent FMADD.D (each one's addend is the
// previous one's result: f10 = f11 * f12 + f10), unrolled 16 times per loop iteration; the loop
// counter and branch are independent of the chain. Cycles between report marks 0 and 1 divided
// by 1024 is the issue distance of an FMA and its dependent FMA: 4 with a four-cycle FMA
// dependence.
#include "elm_test.h"
  TEST_BEGIN
  mv s7, ra
  call elm_fp_enable
  li t0, 1
  fcvt.d.l f11, t0  // 1.0
  fcvt.d.l f12, t0  // 1.0
  fcvt.d.l f10, zero
  // Warm-up: the loop body in the I-cache.
  li s1, 2
1:
  .rept 16
  fmadd.d f10, f11, f12, f10
  .endr
  addi s1, s1, -1
  bnez s1, 1b
  fcvt.d.l f10, zero
  li a0, 0
  call elm_mark
  li s1, 64
2:
  .rept 16
  fmadd.d f10, f11, f12, f10
  .endr
  addi s1, s1, -1
  bnez s1, 2b
  li a0, 1
  call elm_mark
  // 1024 additions of 1.0 are exact.
  fcvt.l.d s4, f10, rtz
  CHECK s4, 1024, 1
  mv ra, s7
  TEST_PASS
