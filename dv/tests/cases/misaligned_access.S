// Misaligned loads and stores of every width within a doubleword, across a 16-byte bus beat, a
// 64-byte line and a 4 KiB page. The core performs them (the access is split in hardware);
// Spike raises an address-misaligned exception instead, which the handler here skips. Each
// check therefore passes when the value is right or the access trapped. On the core the
// testbench runs this program without the Spike comparison and with traps forbidden
// (+no_traps), and the memory scoreboard checks every load value.
#include "elm_test.h"

  // Load at base+off and check unless it trapped.
  .macro MLOAD insn, off, val, code
  li s11, 0
  \insn s4, \off(s0)
  bnez s11, .Lmt\@
  CHECK s4, \val, \code
.Lmt\@:
  .endm

  TEST_BEGIN
  .option push
  .option norvc
  SET_MTVEC handler
  la s0, buf
  MLOAD lh, 1, 0x302, 1
  MLOAD lhu, 7, 0x908, 2
  MLOAD lw, 3, 0x7060504, 3
  MLOAD lw, 6, 0xa090807, 4
  MLOAD lwu, 13, 0x11100f0e, 5
  MLOAD ld, 1, 0x908070605040302, 6
  MLOAD ld, 12, 0x14131211100f0e0d, 7
  MLOAD ld, 61, 0x4544434241403f3e, 8
  MLOAD lh, 63, 0x4140, 9
  // Across the page boundary at buf + 4096.
  li s1, 4093
  add s0, s0, s1
  MLOAD ld, 0, 0xa5a5a5a5a5fffefd, 10
  MLOAD lw, 1, 0xffffffffa5a5fffe, 11
  la s0, buf
  // Misaligned stores, read back with aligned loads.
  li s2, 0x1122334455667788
  li s11, 0
  sd s2, 67(s0)
  bnez s11, 1f
  ld s4, 64(s0)
  CHECK s4, 0x4455667788434241, 20
  ld s4, 72(s0)
  CHECK s4, 0x504f4e4d4c112233, 21
1:
  li s11, 0
  sw s2, 126(s0)
  bnez s11, 2f
  lhu s4, 126(s0)
  CHECK s4, 0x7788, 22
  lhu s4, 128(s0)
  CHECK s4, 0x5566, 23
2:
  li s11, 0
  li s1, 4095
  add s1, s1, s0
  sh s2, 0(s1)
  bnez s11, 3f
  lbu s4, 0(s1)
  CHECK s4, 0x88, 24
  li s1, 4096
  add s1, s1, s0
  lbu s4, 0(s1)
  CHECK s4, 0x77, 25
3:
  .option pop
  TEST_PASS
  TRAP_SKIP_HANDLER handler, 1

  // buf[i] = i + 1 for the first 256 bytes; the first page ends with 0xfd 0xfe 0xff and the
  // next one starts with 0xa5.
  .data
  .align 12
buf:
  .set i, 1
  .rept 256
  .byte i & 0xff
  .set i, i + 1
  .endr
  .space 4096 - 256 - 3, 0
  .byte 0xfd, 0xfe, 0xff
  .space 16, 0xa5
