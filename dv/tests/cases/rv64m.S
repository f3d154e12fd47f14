// RV64M multiply and divide: MUL, MULH, MULHSU, MULHU, DIV, DIVU, REM, REMU and the word forms,
// with the division-by-zero and signed-overflow results that the ISA specification defines
// (M extension, division operations: no exception is raised).
#include "elm_test.h"
  TEST_BEGIN
  TEST_RR mul, 7, 6, 42, 1
  TEST_RR mul, -7, 6, -42, 2
  TEST_RR mul, 0x100000000, 0x100000000, 0, 3
  TEST_RR mul, 0x123456789abcdef, 0x10, 0x123456789abcdef0, 4
  TEST_RR mulh, -1, -1, 0, 5
  TEST_RR mulh, 0x8000000000000000, 0x8000000000000000, 0x4000000000000000, 6
  TEST_RR mulh, 0x8000000000000000, 2, -1, 7
  TEST_RR mulhu, -1, -1, 0xfffffffffffffffe, 8
  TEST_RR mulhu, 0x100000000, 0x100000000, 1, 9
  TEST_RR mulhsu, -1, -1, -1, 10
  TEST_RR mulhsu, 2, -1, 1, 11
  TEST_RR mulhsu, 0x8000000000000000, 2, -1, 12
  TEST_RR div, 20, 6, 3, 13
  TEST_RR div, -20, 6, -3, 14
  TEST_RR div, 20, -6, -3, 15
  TEST_RR div, -20, -6, 3, 16
  TEST_RR div, 5, 0, -1, 17
  TEST_RR div, 0x8000000000000000, -1, 0x8000000000000000, 18
  TEST_RR divu, 20, 6, 3, 19
  TEST_RR divu, -1, 2, 0x7fffffffffffffff, 20
  TEST_RR divu, 5, 0, -1, 21
  TEST_RR rem, 20, 6, 2, 22
  TEST_RR rem, -20, 6, -2, 23
  TEST_RR rem, 20, -6, 2, 24
  TEST_RR rem, 5, 0, 5, 25
  TEST_RR rem, 0x8000000000000000, -1, 0, 26
  TEST_RR remu, 20, 6, 2, 27
  TEST_RR remu, -1, 10, 5, 28
  TEST_RR remu, 5, 0, 5, 29
  TEST_RR mulw, 0x10000, 0x10000, 0, 30
  TEST_RR mulw, 0x7fffffff, 2, -2, 31
  TEST_RR mulw, 0x1ffffffff, 3, -3, 32
  TEST_RR divw, -20, 6, -3, 33
  TEST_RR divw, 0x80000000, -1, 0xffffffff80000000, 34
  TEST_RR divw, 5, 0, -1, 35
  TEST_RR divw, 0x100000014, 6, 3, 36
  TEST_RR divuw, 0xffffffff, 2, 0x7fffffff, 37
  TEST_RR divuw, 0xfffffffe, 1, 0xfffffffffffffffe, 38
  TEST_RR divuw, 5, 0, -1, 39
  TEST_RR remw, -20, 6, -2, 40
  TEST_RR remw, 0x80000000, -1, 0, 41
  TEST_RR remw, 0xfffffffb, 0, -5, 42
  TEST_RR remuw, 0xffffffff, 10, 5, 43
  TEST_RR remuw, 0x1fffffffb, 0, 0xfffffffffffffffb, 44
  // Back-to-back dependent divides and an independent add between them.
  li s2, 1000000
  li s3, 7
  div s4, s2, s3
  addi s5, s2, 1
  div s4, s4, s3
  rem s6, s4, s3
  CHECK s4, 20408, 45
  CHECK s5, 1000001, 46
  CHECK s6, 3, 47
  TEST_PASS
