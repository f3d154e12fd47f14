// Loads passing older stores whose address resolves late (a divide chain computes it): a load
// of the same doubleword (true dependence) and one of another doubleword (false dependence)
// are ready long before the store. The memory queue issues both ahead of the store; the first
// true-dependence load reads the old value, the store's ordering check flushes from it, and the
// store-set predictor, trained by that violation, makes the load of later iterations wait for
// the store's address. A second loop runs the same pattern with the store to another address,
// so the predicted wait must not change any value. Values follow from the ISA; Spike checks
// every retired instruction.
#include "elm_test.h"

  TEST_BEGIN
  .option push
  .option norvc
  la s0, mdp_buf
  li s6, 7
  // True and false dependence: the store writes buf[1], the loads read buf[1] and buf[2].
  li s1, 200
  li s5, 0
1:
  li t0, 64
  div t1, t0, s6            // 9
  div t1, t1, s6            // 1
  slli t1, t1, 3            // 8: the store's offset, known late
  add t2, s0, t1
  sd s1, 0(t2)              // buf[1] = s1
  ld t3, 8(s0)              // true dependence
  ld t4, 16(s0)             // false dependence
  add s5, s5, t3
  add s5, s5, t4
  addi s1, s1, -1
  bnez s1, 1b
  // sum of 1..200 plus 200 times buf[2] (5)
  CHECK s5, 21100, 1
  ld t3, 8(s0)
  CHECK t3, 1, 2
  // The same loads after a store that goes to buf[3] instead: no dependence, same code shape.
  li s1, 100
  li s5, 0
2:
  li t0, 128
  div t1, t0, s6            // 18
  div t1, t1, s6            // 2
  addi t1, t1, 1            // 3
  slli t1, t1, 3            // 24
  add t2, s0, t1
  sd s1, 0(t2)              // buf[3] = s1
  ld t3, 8(s0)              // buf[1], still 1
  ld t4, 24(s0)             // buf[3]: true dependence on this iteration's store
  add s5, s5, t3
  add s5, s5, t4
  addi s1, s1, -1
  bnez s1, 2b
  // 100 * 1 plus the sum of 1..100
  CHECK s5, 5150, 3
  .option pop
  TEST_PASS

  .data
  .align 6
mdp_buf:
  .dword 0, 0, 5, 0, 0, 0, 0, 0
