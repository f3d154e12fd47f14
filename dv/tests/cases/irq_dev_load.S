// Interrupts while a device load is outstanding at the ROB head (doc/units/commit.rst,
// "Interrupts"), in lock-step with Spike under random machine software and external interrupt
// lines (+irq_random, +irq_mask=808) and random AXI timing: a loop stores i to a device
// doubleword (0x4000_0800, the HTIF page past tohost and fromhost) and loads it back, so that
// every load is a device load performed at the ROB head, with its read on the bus for 1 to 40
// cycles. An interrupt that arrives while the load's read is out waits for it: the load retires
// and the interrupt is taken before the next instruction; one that arrives before the read is
// sent squashes the load, which reads again after the handler. Either way the value read is i.
// The co-simulation compares every retired instruction and trap with Spike; commit's assertions
// check that a waiting head load is interrupted only with the head permission withdrawn and no
// device access under way. Expected values (from the ISA): each load returns the value just
// stored, the sum 0 + 1 + ... + 1999 = 1999000, at least one interrupt, and at least one taken
// right after a device load retired (mepc = the branch after the load).
#include "elm_test.h"
  .equ DEV, 0x40000800
  .equ NITER, 2000
  TEST_BEGIN
  // On Spike alone (marchid nonzero; this core's reads 0, and the co-simulation takes the
  // core's value) no line rises: the program ends at once there.
  csrr t0, marchid
  beqz t0, 0f
  TEST_PASS
0:
  SET_MTVEC handler
  li s10, 0
  li s9, 0
  la s8, after_load
  // Machine software and external interrupts on.
  li t0, 0x808
  csrs mie, t0
  csrsi mstatus, 8
  li s0, NITER
  li s1, 0
  li s3, 0
  li s4, DEV
1:
  sd s1, 0(s4)
  ld a1, 0(s4)
after_load:
  bne a1, s1, 90f
  add s3, s3, a1
  addi s1, s1, 1
  bne s1, s0, 1b
  csrci mstatus, 8
  li t0, 0x808
  csrc mie, t0
  li t1, 1999000
  bne s3, t1, 91f
  beqz s10, 92f
  beqz s9, 93f
  TEST_PASS
90:
  TEST_FAIL 1
91:
  TEST_FAIL 2
92:
  TEST_FAIL 3
93:
  TEST_FAIL 4

  // Interrupt handler: count the interrupts (s10) and those taken right after the device load
  // retired (s9), return. The line falls 1 to 32 cycles after the interrupt is taken, so the
  // same cause may be taken again after the return.
  .align 2
handler:
  csrr t5, mcause
  bgez t5, 94f
  addi s10, s10, 1
  csrr t5, mepc
  bne t5, s8, 2f
  addi s9, s9, 1
2:
  mret
94:
  TEST_FAIL 5
