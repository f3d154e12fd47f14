// A store and a younger load of the same bytes whose common base resolves late (a divide chain
// computes it), so that the memory queue can send both to the address pipes in the same cycle:
// the store writes its store-queue entry at the end of DC1 and the load searches in DC1, so
// the load must not take the old memory value. Full overlap (doubleword), partial overlap
// (word store, doubleword load; doubleword store, byte load at an offset) and no overlap (the
// next doubleword) each run in a loop whose sum has a value fixed by the ISA; Spike checks
// every retired instruction.
#include "elm_test.h"

  TEST_BEGIN
  .option push
  .option norvc
  la s0, msc_buf
  li s6, 7
  // Full overlap: sd then ld of the same doubleword.
  li s1, 100
  li s5, 0
1:
  li t0, 49
  div t1, t0, s6            // 7
  div t1, t1, s6            // 1
  slli t1, t1, 3            // 8, known late
  add t2, s0, t1            // &buf[1]
  sd s1, 0(t2)
  ld t3, 0(t2)              // s1
  add s5, s5, t3
  addi s1, s1, -1
  bnez s1, 1b
  CHECK s5, 5050, 1         // 1 + 2 + ... + 100
  // Partial overlap: sw into the low word, ld of the doubleword (high word stays 3).
  li t0, 3
  sd t0, 16(s0)
  li s1, 100
  li s5, 0
2:
  li t0, 49
  div t1, t0, s6
  div t1, t1, s6
  slli t1, t1, 4            // 16, known late
  add t2, s0, t1            // &buf[2]
  sw s1, 4(t2)              // high word = s1
  ld t3, 0(t2)              // (s1 << 32) | 3
  srli t4, t3, 32
  add s5, s5, t4
  andi t4, t3, 0xff
  add s5, s5, t4
  addi s1, s1, -1
  bnez s1, 2b
  CHECK s5, 5350, 2         // 5050 + 100 * 3
  // Partial overlap: sd of the doubleword, lbu of byte 5.
  li s1, 100
  li s5, 0
3:
  li t0, 49
  div t1, t0, s6
  div t1, t1, s6
  slli t1, t1, 5            // 32, known late
  add t2, s0, t1            // &buf[4]
  slli t3, s1, 40           // byte 5 = s1
  sd t3, 0(t2)
  lbu t4, 5(t2)
  add s5, s5, t4
  addi s1, s1, -1
  bnez s1, 3b
  CHECK s5, 5050, 3
  // No overlap: sd of buf[5], ld of buf[6] (stays 9).
  li s1, 100
  li s5, 0
4:
  li t0, 49
  div t1, t0, s6
  div t1, t1, s6
  addi t1, t1, 4            // 5
  slli t1, t1, 3            // 40, known late
  add t2, s0, t1            // &buf[5]
  sd s1, 0(t2)
  ld t3, 8(t2)              // buf[6]
  add s5, s5, t3
  addi s1, s1, -1
  bnez s1, 4b
  CHECK s5, 900, 4
  ld t3, 40(s0)
  CHECK t3, 1, 5
  .option pop
  TEST_PASS

  .data
  .align 6
msc_buf:
  .dword 0, 0, 0, 0, 0, 0, 9, 0
