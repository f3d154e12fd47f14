// Illegal-instruction exception (cause 2) from machine mode: the defined illegal compressed
// encoding (all zero), a reserved major opcode, a write to a read-only CSR, a floating-point
// instruction with mstatus.FS = Off, and a reserved rounding mode (privileged specification,
// machine cause register; ISA specification, C extension and F extension). mepc is the
// address of the instruction; mtval is implementation-defined here and is not read.
#include "elm_test.h"
  TEST_BEGIN
  SET_MTVEC handler
  li s11, 0
t1:
  .half 0x0000
  CHECK_TRAP 2, t1, 1
t2:
  .word 0x0000000b
  CHECK_TRAP 2, t2, 2
t3:
  csrw mvendorid, zero
  CHECK_TRAP 2, t3, 3
  li t0, 0x6000
  csrc mstatus, t0
t4:
  fadd.d f1, f2, f3
  CHECK_TRAP 2, t4, 4
  li t0, 0x2000
  csrs mstatus, t0
t5:
  .word 0x023150d3
  CHECK_TRAP 2, t5, 5
  CHECK s11, 5, 6
  TEST_PASS
  TRAP_SKIP_HANDLER handler, 0
