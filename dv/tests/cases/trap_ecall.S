// Environment call from machine mode (cause 11): mepc is the ECALL itself, execution resumes
// after it with mepc + 4 (privileged specification, machine cause register).
#include "elm_test.h"
  TEST_BEGIN
  SET_MTVEC handler
  li s11, 0
t1:
  ecall
  CHECK_TRAP 11, t1, 1
  li a7, 93
t2:
  ecall
  CHECK_TRAP 11, t2, 2
  CHECK s11, 2, 3
  TEST_PASS
  TRAP_SKIP_HANDLER handler, 1
