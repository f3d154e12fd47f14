// Breakpoint exception (cause 3) from EBREAK and C.EBREAK; resumes after 4 and 2 bytes.
#include "elm_test.h"
  TEST_BEGIN
  SET_MTVEC handler
  li s11, 0
t1:
  ebreak
  CHECK_TRAP 3, t1, 1
  .option push
  .option rvc
t2:
  c.ebreak
  .option pop
  CHECK_TRAP 3, t2, 2
  CHECK s11, 2, 3
  TEST_PASS
  TRAP_SKIP_HANDLER handler, 0
