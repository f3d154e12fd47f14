// RV64I loads and stores of every width with sign and zero extension, positive and negative
// offsets, store-to-load forwarding of partial widths, FENCE, and FENCE.I after a store to
// the instruction stream (ISA specification, load and store instructions; Zifencei).
#include "elm_test.h"
  TEST_BEGIN
  la s0, data
  // Loads of a known pattern.
  lb s4, 0(s0)
  CHECK s4, 0xffffffffffffff88, 1
  lbu s4, 0(s0)
  CHECK s4, 0x88, 2
  lb s4, 1(s0)
  CHECK s4, 0x77, 3
  lh s4, 0(s0)
  CHECK s4, 0x7788, 4
  lh s4, 6(s0)
  CHECK s4, 0x1122, 5
  lh s4, 8(s0)
  CHECK s4, 0xffffffffffffff00, 6
  lhu s4, 14(s0)
  CHECK s4, 0x99aa, 7
  lh s4, 14(s0)
  CHECK s4, 0xffffffffffff99aa, 8
  lw s4, 0(s0)
  CHECK s4, 0x55667788, 9
  lw s4, 12(s0)
  CHECK s4, 0xffffffff99aabbcc, 10
  lwu s4, 12(s0)
  CHECK s4, 0x99aabbcc, 11
  ld s4, 0(s0)
  CHECK s4, 0x1122334455667788, 12
  ld s4, 8(s0)
  CHECK s4, 0x99aabbccddeeff00, 13
  addi s1, s0, 16
  ld s4, -16(s1)
  CHECK s4, 0x1122334455667788, 14
  lbu s4, -1(s1)
  CHECK s4, 0x99, 15
  // Stores of every width, read back wider and narrower (store-to-load forwarding).
  la s1, buf
  li s2, 0x0123456789abcdef
  sd s2, 0(s1)
  li s3, 0xa5
  sb s3, 3(s1)
  ld s4, 0(s1)
  CHECK s4, 0x01234567a5abcdef, 20
  li s3, 0x5a5a
  sh s3, 6(s1)
  ld s4, 0(s1)
  CHECK s4, 0x5a5a4567a5abcdef, 21
  li s3, 0xdeadbeef
  sw s3, 8(s1)
  sw s3, 12(s1)
  ld s4, 8(s1)
  CHECK s4, 0xdeadbeefdeadbeef, 22
  lw s4, 4(s1)
  CHECK s4, 0x5a5a4567, 23
  lhu s4, 2(s1)
  CHECK s4, 0xa5ab, 24
  lb s4, 11(s1)
  CHECK s4, 0xffffffffffffffde, 25
  sd zero, 16(s1)
  sb s2, 23(s1)
  ld s4, 16(s1)
  CHECK s4, 0xef00000000000000, 26
  // A store then a load of another line, then of the same line (ordering).
  sd s2, 64(s1)
  ld s4, 128(s1)
  CHECK s4, 0, 27
  ld s4, 64(s1)
  CHECK s4, 0x0123456789abcdef, 28
  fence
  fence rw, rw
  fence r, r
  fence w, w
  // FENCE.I: overwrite the immediate of an instruction and execute it.
  la s1, patch
  lw s2, 0(s1)
  li s3, 0xfff00000
  not s3, s3
  and s2, s2, s3
  li s3, 0x07b00000
  or s2, s2, s3
  sw s2, 0(s1)
  fence.i
  .option push
  .option norvc
  j patch
  .balign 4
patch:
  addi s4, zero, 1
  .option pop
  CHECK s4, 123, 30
  TEST_PASS

  .data
  .align 4
data:
  .dword 0x1122334455667788
  .dword 0x99aabbccddeeff00
  .align 6
buf:
  .space 256
