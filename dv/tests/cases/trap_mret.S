// MRET: returns to mepc, sets mstatus.MIE from MPIE, sets MPIE, and sets MPP to the least
// privileged mode (U) (privileged specification, trap-return instructions). Interrupts are
// not enabled in mie, so MIE = 1 takes no interrupt.
#include "elm_test.h"
  TEST_BEGIN
  // MPIE = 1, MPP = M: after MRET, MIE = 1, MPIE = 1, MPP = U.
  li t0, 0x1888
  csrc mstatus, t0
  li t0, 0x1880
  csrs mstatus, t0
  la t0, 1f
  csrw mepc, t0
  mret
  TEST_FAIL 1
1:
  csrr s4, mstatus
  andi s5, s4, 0x8
  CHECK s5, 0x8, 2
  andi s5, s4, 0x80
  CHECK s5, 0x80, 3
  li t0, 0x1800
  and s5, s4, t0
  CHECK s5, 0, 4
  // MPIE = 0, MPP = M: after MRET, MIE = 0.
  li t0, 0x1800
  csrs mstatus, t0
  li t0, 0x80
  csrc mstatus, t0
  la t0, 2f
  csrw mepc, t0
  mret
  TEST_FAIL 5
2:
  csrr s4, mstatus
  andi s5, s4, 0x8
  CHECK s5, 0, 6
  andi s5, s4, 0x80
  CHECK s5, 0x80, 7
  // mepc bit 0 always reads zero (IALIGN = 16).
  li t0, 0x80001235
  csrw mepc, t0
  csrr s4, mepc
  CHECK s4, 0x80001234, 8
  TEST_PASS
