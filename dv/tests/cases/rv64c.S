// RV64C: every compressed integer instruction of RV64GC, executed and checked (C extension).
// The compressed floating-point loads and stores are in rv64dc_fcsr.
#include "elm_test.h"
  TEST_BEGIN
  .option push
  .option rvc
  // Constants and immediates.
  c.li a0, -32
  CHECK a0, -32, 1
  c.li a1, 31
  CHECK a1, 31, 2
  c.addi a0, 5
  CHECK a0, -27, 3
  li a2, 0x7fffffff
  c.addiw a2, 1
  CHECK a2, 0xffffffff80000000, 4
  c.lui a3, 0x1
  CHECK a3, 0x1000, 5
  c.lui a3, 0xfffe0
  CHECK a3, 0xfffffffffffe0000, 6
  c.nop
  // Register-register.
  li a0, 0x0f0f
  li a1, 0x00ff
  c.mv a4, a0
  c.add a4, a1
  CHECK a4, 0x100e, 10
  c.mv a4, a0
  c.sub a4, a1
  CHECK a4, 0x0e10, 11
  c.mv a4, a0
  c.xor a4, a1
  CHECK a4, 0x0ff0, 12
  c.mv a4, a0
  c.or a4, a1
  CHECK a4, 0x0fff, 13
  c.mv a4, a0
  c.and a4, a1
  CHECK a4, 0x000f, 14
  li a4, 0x80000000
  li a5, 1
  c.subw a4, a5
  CHECK a4, 0x7fffffff, 15
  c.addw a4, a5
  CHECK a4, 0xffffffff80000000, 16
  // Shifts and ANDI.
  li a0, -256
  c.srli a0, 4
  CHECK a0, 0x0ffffffffffffff0, 20
  li a0, -256
  c.srai a0, 4
  CHECK a0, -16, 21
  li a0, 0x1234
  c.andi a0, -4
  CHECK a0, 0x1234, 22
  c.andi a0, 0x1c
  CHECK a0, 0x14, 23
  li a0, 1
  c.slli a0, 63
  CHECK a0, 0x8000000000000000, 24
  // Stack-pointer forms.
  mv s5, sp
  c.addi16sp sp, -64
  sub s4, s5, sp
  CHECK s4, 64, 30
  c.addi4spn a2, sp, 16
  addi s4, sp, 16
  bne a2, s4, 90f
  li a0, 0x1122334455667788
  c.sdsp a0, 8(sp)
  c.swsp a0, 16(sp)
  c.ldsp a1, 8(sp)
  CHECK a1, 0x1122334455667788, 31
  c.lwsp a1, 16(sp)
  CHECK a1, 0x55667788, 32
  c.lwsp a1, 12(sp)
  CHECK a1, 0x11223344, 33
  c.addi16sp sp, 64
  bne sp, s5, 90f
  // Register-based loads and stores (x8-x15).
  la s0, buf
  li a0, 0xfedcba9876543210
  c.sd a0, 8(s0)
  c.sw a0, 16(s0)
  c.ld a1, 8(s0)
  CHECK a1, 0xfedcba9876543210, 40
  c.lw a1, 16(s0)
  CHECK a1, 0x76543210, 41
  c.lw a1, 12(s0)
  CHECK a1, 0xfffffffffedcba98, 42
  // Jumps and branches.
  li a0, 0
  c.beqz a0, 1f
  TEST_FAIL 50
1:
  c.bnez a0, 2f
  li a0, 3
  c.bnez a0, 3f
2:
  TEST_FAIL 51
3:
  c.j 4f
  TEST_FAIL 52
4:
  la a1, 5f
  c.jr a1
  TEST_FAIL 53
5:
  la a1, 6f
  c.jalr a1
7:
  TEST_FAIL 54
6:
  la a2, 7b
  bne ra, a2, 90f
  // c.mv of a wide value, c.add with sp as source.
  li a3, -1
  c.mv a4, a3
  CHECK a4, -1, 55
  li a4, 0
  c.add a4, sp
  bne a4, sp, 90f
  .option pop
  TEST_PASS
90:
  TEST_FAIL 99

  .data
  .align 4
buf:
  .space 64
