// Privilege changes: MRET to S and U mode, environment calls from U mode (cause 8) and S mode
// (cause 9), MRET executed in U mode (illegal instruction, cause 2), and the return to M mode
// through the trap handler. PMP entry 0 grants S and U access to all memory (a hart with PMP
// entries denies S/U accesses that match none).
#include "elm_test.h"
  TEST_BEGIN
  SET_MTVEC handler
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  // U mode: ECALL.
  la s7, 1f
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_ecall
  csrw mepc, t0
  mret
1:
  CHECK s8, 8, 1
  // S mode: ECALL.
  la s7, 2f
  li t0, 0x1800
  csrc mstatus, t0
  li t0, 0x0800
  csrs mstatus, t0
  la t0, user_ecall
  csrw mepc, t0
  mret
2:
  CHECK s8, 9, 2
  // U mode: MRET is illegal.
  la s7, 3f
  li t0, 0x1800
  csrc mstatus, t0
  la t0, user_mret
  csrw mepc, t0
  mret
3:
  CHECK s8, 2, 3
  la t0, user_mret
  bne s9, t0, 90f
  TEST_PASS
90:
  TEST_FAIL 99

user_ecall:
  ecall
  TEST_FAIL 10
user_mret:
  mret
  TEST_FAIL 11

  // Record the trap and return to machine mode at s7.
  .align 2
handler:
  csrr s8, mcause
  csrr s9, mepc
  li t0, 0x1800
  csrs mstatus, t0
  csrw mepc, s7
  mret
