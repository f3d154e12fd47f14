// RV64I integer register-register and register-immediate instructions, LUI and AUIPC, with
// operand values at the sign and width boundaries of the ISA specification (RV32I and RV64I
// base integer instruction sets, integer computational instructions).
#include "elm_test.h"
  TEST_BEGIN
  // ADD / SUB / ADDI
  TEST_RR add, 1, 2, 3, 1
  TEST_RR add, 0x7fffffffffffffff, 1, 0x8000000000000000, 2
  TEST_RR add, -1, -1, -2, 3
  TEST_RR sub, 0, 1, -1, 4
  TEST_RR sub, 0x8000000000000000, 1, 0x7fffffffffffffff, 5
  TEST_RI addi, 5, -6, -1, 6
  TEST_RI addi, 0x7fffffffffffffff, 2047, 0x80000000000007fe, 7
  TEST_RI addi, 0, -2048, -2048, 8
  // Logical
  TEST_RR and, 0xff00ff00ff00ff00, 0x0ff00ff00ff00ff0, 0x0f000f000f000f00, 10
  TEST_RR or, 0xff00ff00ff00ff00, 0x0ff00ff00ff00ff0, 0xfff0fff0fff0fff0, 11
  TEST_RR xor, 0xff00ff00ff00ff00, 0x0ff00ff00ff00ff0, 0xf0f0f0f0f0f0f0f0, 12
  TEST_RI andi, 0x123456789abcdef0, -16, 0x123456789abcdef0, 13
  TEST_RI andi, 0x123456789abcdef0, 0x7ff, 0x6f0, 14
  TEST_RI ori, 0x1000, -2048, -2048, 15
  TEST_RI ori, 0x1000, 0x0ff, 0x10ff, 16
  TEST_RI xori, 0x00ff00ff00ff00ff, -1, 0xff00ff00ff00ff00, 17
  TEST_RI xori, 0x00ff00ff00ff00ff, 0x70f, 0x00ff00ff00ff07f0, 18
  // Compare
  TEST_RR slt, -1, 0, 1, 20
  TEST_RR slt, 0, -1, 0, 21
  TEST_RR slt, 5, 5, 0, 22
  TEST_RR sltu, -1, 0, 0, 23
  TEST_RR sltu, 0, -1, 1, 24
  TEST_RI slti, -5, -4, 1, 25
  TEST_RI slti, 0x8000000000000000, 0, 1, 26
  TEST_RI sltiu, 3, -1, 1, 27
  TEST_RI sltiu, 0, 1, 1, 28
  TEST_RI sltiu, 1, 1, 0, 29
  // Shifts (64-bit: six-bit shift amount from rs2)
  TEST_RR sll, 1, 63, 0x8000000000000000, 30
  TEST_RR sll, 0x5, 0x41, 0xa, 31
  TEST_RR srl, 0x8000000000000000, 63, 1, 32
  TEST_RR srl, -1, 0x44, 0x0fffffffffffffff, 33
  TEST_RR sra, 0x8000000000000000, 63, -1, 34
  TEST_RR sra, 0x8000000000000000, 0x3c, -8, 35
  TEST_RI slli, 0x3, 62, 0xc000000000000000, 36
  TEST_RI srli, 0xf000000000000000, 60, 0xf, 37
  TEST_RI srai, 0xf000000000000000, 60, -1, 38
  TEST_RI srai, 0x7000000000000000, 60, 7, 39
  // Word operations: 32-bit result sign-extended
  TEST_RR addw, 0x7fffffff, 1, 0xffffffff80000000, 40
  TEST_RR addw, 0xffffffff00000005, 0x0000000100000003, 8, 41
  TEST_RR subw, 0, 1, -1, 42
  TEST_RR subw, 0x80000000, 1, 0x7fffffff, 43
  TEST_RI addiw, 0x7fffffff, 1, 0xffffffff80000000, 44
  TEST_RI addiw, 0x123456789, 0, 0x23456789, 45
  TEST_RR sllw, 1, 31, 0xffffffff80000000, 46
  TEST_RR sllw, 1, 0x21, 2, 47
  TEST_RR srlw, 0xffffffff80000000, 31, 1, 48
  TEST_RR srlw, 0xffffffffffffffff, 0x24, 0x0fffffff, 49
  TEST_RR sraw, 0x80000000, 31, -1, 50
  TEST_RR sraw, 0x0000000180000000, 4, 0xfffffffff8000000, 51
  TEST_RI slliw, 0x3, 31, 0xffffffff80000000, 52
  TEST_RI srliw, 0xffffffff80000000, 28, 0x8, 53
  TEST_RI sraiw, 0x0000000080000000, 28, -8, 54
  TEST_RI sraiw, 0xffffffff70000000, 28, 7, 55
  // LUI and AUIPC
  lui s4, 0x80000
  CHECK s4, 0xffffffff80000000, 60
  lui s4, 0x7ffff
  CHECK s4, 0x7ffff000, 61
1:
  auipc s4, 0
  la s5, 1b
  bne s4, s5, 2f
3:
  auipc s4, 0x1
  la s5, 3b
  sub s4, s4, s5
  CHECK s4, 0x1000, 62
4:
  auipc s4, 0xfffff
  la s5, 4b
  sub s4, s5, s4
  CHECK s4, 0x1000, 65
  // Writes to x0 are discarded.
  li x0, 5
  addi x0, x0, 1
  CHECK x0, 0, 63
  TEST_PASS
2:
  TEST_FAIL 64
