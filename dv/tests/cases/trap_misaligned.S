// Address-misaligned exceptions of the atomic instructions: a misaligned LR raises a load
// address-misaligned exception (cause 4), a misaligned SC or AMO a store/AMO
// address-misaligned exception (cause 6); mtval is the effective address (A extension;
// privileged specification, machine trap value register). Plain loads and stores that are
// misaligned are performed by the core (see misaligned_access). No instruction fetch can be
// misaligned with the C extension, so cause 0 cannot be raised.
#include "elm_test.h"
  TEST_BEGIN
  SET_MTVEC handler
  li s11, 0
  la s0, buf
  addi s1, s0, 2
t1:
  lr.w s4, (s1)
  CHECK_TRAP 4, t1, 1
  bne s10, s1, 90f
  addi s1, s0, 4
t2:
  lr.d s4, (s1)
  CHECK_TRAP 4, t2, 2
  bne s10, s1, 90f
t3:
  sc.d s4, s2, (s1)
  CHECK_TRAP 6, t3, 3
  bne s10, s1, 90f
  addi s1, s0, 1
t4:
  amoadd.w s4, s2, (s1)
  CHECK_TRAP 6, t4, 4
  bne s10, s1, 90f
  addi s1, s0, 12
t5:
  amoswap.d s4, s2, (s1)
  CHECK_TRAP 6, t5, 5
  bne s10, s1, 90f
  CHECK s11, 5, 6
  // Memory is unchanged.
  ld s4, 0(s0)
  CHECK s4, 0, 7
  ld s4, 8(s0)
  CHECK s4, 0, 8
  TEST_PASS
90:
  TEST_FAIL 99
  TRAP_SKIP_HANDLER handler, 1

  .data
  .align 4
buf:
  .space 32
