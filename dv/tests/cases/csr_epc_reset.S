// mepc and sepc before their first write (the privileged specification: with C, bit 0 of mepc
// and sepc is always zero; doc/registers.rst, "bit 0 reads zero"): the first CSR accesses of
// the program read sepc and mepc, and bit 0 of each must read zero. Run from random power-up
// states (top.list lines with their own +verilator+seed). The co-simulation compares both
// registers with Spike's in every bit from the first retirement on, and each read's result.
#include "elm_test.h"

  TEST_BEGIN
  csrr s2, sepc
  csrr s3, mepc
  andi t0, s2, 1
  CHECK t0, 0, 1                   // sepc bit 0
  andi t0, s3, 1
  CHECK t0, 0, 2                   // mepc bit 0
  TEST_PASS
