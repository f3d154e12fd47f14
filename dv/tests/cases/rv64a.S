// RV64A: LR/SC of both widths, success and failure, and every AMO of both widths with the
// acquire and release bits (A extension). Results follow the specification: rd gets the old
// memory value (sign-extended for .W), memory gets the operation's result.
#include "elm_test.h"

  .macro AMO insn, addr, src, old, code
  li s2, \src
  \insn s4, s2, (\addr)
  CHECK s4, \old, \code
  .endm

  TEST_BEGIN
  la s0, word
  la s1, dword
  AMO amoadd.w, s0, 1, 0xffffffff80000001, 1
  AMO amoswap.w, s0, 0x12345678, 0xffffffff80000002, 2
  AMO amoxor.w, s0, 0xff, 0x12345678, 3
  AMO amoand.w.aq, s0, 0xf0f0f0f0, 0x12345687, 4
  AMO amoor.w.rl, s0, 0xf, 0x10305080, 5
  AMO amomin.w, s0, -1, 0x1030508f, 6
  AMO amomax.w.aqrl, s0, 5, -1, 7
  AMO amominu.w, s0, 0xfffffffe, 5, 8
  AMO amomaxu.w, s0, 0xfffffffe, 5, 9
  lw s4, 0(s0)
  CHECK s4, -2, 10
  AMO amoadd.d, s1, 1, 0x7fffffffffffffff, 11
  AMO amomax.d, s1, 0, 0x8000000000000000, 12
  AMO amomin.d, s1, -5, 0, 13
  AMO amomaxu.d, s1, 3, -5, 14
  AMO amominu.d.aq, s1, 3, -5, 15
  AMO amoswap.d.rl, s1, 0x1122334455667788, 3, 16
  AMO amoxor.d, s1, -1, 0x1122334455667788, 17
  AMO amoand.d.aqrl, s1, 0xffff0000ffff0000, 0xeeddccbbaa998877, 18
  AMO amoor.d, s1, 1, 0xeedd0000aa990000, 19
  ld s4, 0(s1)
  CHECK s4, 0xeedd0000aa990001, 20
  // LR/SC: success writes 0 and the value; a second SC without a reservation fails.
  lr.d s4, (s1)
  CHECK s4, 0xeedd0000aa990001, 21
  li s2, 42
  sc.d s5, s2, (s1)
  CHECK s5, 0, 22
  ld s4, 0(s1)
  CHECK s4, 42, 23
  li s2, 43
  sc.d s5, s2, (s1)
  beqz s5, 90f
  ld s4, 0(s1)
  CHECK s4, 42, 24
  lr.w.aq s4, (s0)
  CHECK s4, -2, 25
  li s2, 7
  sc.w.rl s5, s2, (s0)
  CHECK s5, 0, 26
  lw s4, 0(s0)
  CHECK s4, 7, 27
  // Atomic increment loop.
  li s6, 10
1:
  lr.w s4, (s0)
  addiw s4, s4, 3
  sc.w s5, s4, (s0)
  bnez s5, 1b
  addi s6, s6, -1
  bnez s6, 1b
  lw s4, 0(s0)
  CHECK s4, 37, 28
  // AMO with rd = x0 still writes memory.
  li s2, 100
  amoadd.d zero, s2, (s1)
  ld s4, 0(s1)
  CHECK s4, 142, 29
  TEST_PASS
90:
  TEST_FAIL 99

  .data
  .align 3
word:
  .word 0x80000001
  .word 0x5a5a5a5a
dword:
  .dword 0x7fffffffffffffff
