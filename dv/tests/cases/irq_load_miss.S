// Interrupts while loads wait for D-cache misses (doc/units/commit.rst, "Interrupts"),
// self-checking under random interrupt lines (+irq_random): a load at the ROB head that waits
// for its miss is squashed by the interrupt and executes again after the handler, so the sum
// of 1,024 values read back from a 64 KiB buffer (twice the largest D-cache, every line a miss
// on the way back) is exact; device loads and stores at 0x4000_0800 (the HTIF page, past
// tohost and fromhost) interleave with them. The handler counts the interrupts and masks the
// line's enable; the loop enables them again.
// commit's assertions check that no interrupt is taken at a waiting head load unless the head
// permission was withdrawn and no device access is under way. Expected values: the sum
// 0 + 1 + ... + 1023 = 523776, and at least one interrupt.
#include "elm_test.h"
  .equ BUF, 0x80400000
  .equ DEV, 0x40000800
  .equ NLINES, 1024
  TEST_BEGIN
  // On Spike (marchid nonzero; this core's reads 0) the program ends at once: the runner needs
  // Spike to pass, and the checks are for the core only.
  csrr t0, marchid
  beqz t0, 0f
  TEST_PASS
0:
  SET_MTVEC handler
  li s10, 0
  // Fill: value i in line i.
  li s0, BUF
  li s1, 0
  li s2, NLINES
1:
  sd s1, 0(s0)
  addi s0, s0, 64
  addi s1, s1, 1
  bne s1, s2, 1b
  fence
  // Interrupts on: MSI, MTI, MEI.
  li t0, 0x888
  csrs mie, t0
  csrsi mstatus, 8
  // Read back with interrupts arriving at random.
  li s0, BUF
  li s1, 0
  li s3, 0
  li s4, DEV
2:
  ld a0, 0(s0)
  add s3, s3, a0
  sd s1, 0(s4)
  ld a1, 0(s4)
  bne a1, s1, 90f
  addi s0, s0, 64
  addi s1, s1, 1
  li t0, 0x888
  csrs mie, t0
  bne s1, s2, 2b
  csrci mstatus, 8
  li t0, 0x888
  csrc mie, t0
  li t1, 523776
  bne s3, t1, 91f
  beqz s10, 92f
  TEST_PASS
90:
  TEST_FAIL 1
91:
  TEST_FAIL 2
92:
  TEST_FAIL 3

  // Interrupt handler: count, mask the interrupt's enable bit (cause = bit number), return.
  .align 2
handler:
  csrr t5, mcause
  bgez t5, 93f
  addi s10, s10, 1
  andi t5, t5, 63
  li t4, 1
  sll t4, t4, t5
  csrc mie, t4
  mret
93:
  TEST_FAIL 4
