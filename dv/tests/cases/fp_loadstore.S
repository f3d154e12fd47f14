// Floating-point loads and stores (ISA specification, F, D and C extensions): FLW, FSW, FLD,
// FSD at positive and negative offsets, C.FLD, C.FSD, C.FLDSP, C.FSDSP at their smallest and
// largest offsets, NaN boxing of FLW, FSW of a register that is not NaN-boxed, forwarding from
// FP stores to integer loads and from integer stores (full and partial overlap) to FP loads,
// FP load-to-use chains, and a strided FP copy over 8 KiB (misses in the Management
// configuration's D-cache). Loaded values are compared with Spike by the commit scoreboard and
// with the memory image by the memory scoreboard; checks below use values the program wrote.
#include "elm_test.h"
  TEST_BEGIN
  call elm_fp_enable
  la s0, buf
  li t0, 2048
  add s1, s0, t0

  // ---- FLD/FSD and FLW/FSW at offsets -2048..2047 -------------------------------------------
  li t0, 0x400921fb54442d18
  sd t0, 0(s0)
  fld f1, 0(s0)
  fmv.x.d a2, f1
  CHECK a2, 0x400921fb54442d18, 1
  fsd f1, -2048(s1)
  fsd f1, 2040(s0)
  fld f2, 2040(s0)
  fld f3, -2048(s1)
  feq.d a2, f2, f3
  CHECK a2, 1, 2
  li t0, 0x40490fdb
  sw t0, 16(s0)
  flw f4, 16(s0)
  fmv.x.d a2, f4
  CHECK a2, 0xffffffff40490fdb, 3
  fsw f4, 2044(s0)
  lwu a2, 2044(s0)
  CHECK a2, 0x40490fdb, 4
  flw f5, -2028(s1)
  fmv.x.d a2, f5
  CHECK a2, 0xffffffff00000000, 4
  // FSW of a register that is not NaN-boxed stores bits 31:0.
  li t0, 0x12345678cafef00d
  fmv.d.x f6, t0
  fsw f6, 24(s0)
  lwu a2, 24(s0)
  CHECK a2, 0xcafef00d, 5
  flw f7, 24(s0)
  fmv.x.d a2, f7
  CHECK a2, 0xffffffffcafef00d, 6

  // ---- Forwarding between integer and FP stores and loads -----------------------------------
  li t0, 0x0123456789abcdef
  fmv.d.x f8, t0
  fsd f8, 32(s0)
  ld a2, 32(s0)
  CHECK a2, 0x0123456789abcdef, 7
  lw a2, 36(s0)
  CHECK a2, 0x01234567, 8
  lbu a2, 33(s0)
  CHECK a2, 0xcd, 9
  li t0, 0x7ff0000000000001
  sd t0, 40(s0)
  fld f9, 40(s0)
  fmv.x.d a2, f9
  CHECK a2, 0x7ff0000000000001, 10
  // Two stores (word and byte) partly overlapping the doubleword loaded by FLD.
  sd zero, 48(s0)
  li t0, 0x3ff00000
  sw t0, 52(s0)
  li t0, 0x80
  sb t0, 50(s0)
  fld f10, 48(s0)
  fmv.x.d a2, f10
  CHECK a2, 0x3ff0000000800000, 11
  fsw f4, 56(s0)
  fsw f4, 60(s0)
  ld a2, 56(s0)
  CHECK a2, 0x40490fdb40490fdb, 12
  fld f11, 56(s0)
  fmv.x.d a2, f11
  CHECK a2, 0x40490fdb40490fdb, 13

  // ---- Compressed FP loads and stores -------------------------------------------------------
  .option push
  .option rvc
  mv a4, s0
  li t0, 0x4000000000000000
  fmv.d.x f8, t0
  li t0, 0xc008000000000000
  fmv.d.x f9, t0
  c.fsd f8, 0(a4)
  c.fsd f9, 248(a4)
  c.fld f10, 248(a4)
  c.fld f11, 0(a4)
  fmv.x.d a2, f10
  CHECK a2, 0xc008000000000000, 14
  fmv.x.d a2, f11
  CHECK a2, 0x4000000000000000, 15
  mv s2, sp
  addi sp, sp, -512
  c.fsdsp f8, 0(sp)
  c.fsdsp f9, 504(sp)
  c.fsdsp f10, 256(sp)
  c.fldsp f12, 504(sp)
  c.fldsp f13, 0(sp)
  c.fldsp f14, 256(sp)
  ld a2, 504(sp)
  CHECK a2, 0xc008000000000000, 16
  fmv.x.d a2, f13
  CHECK a2, 0x4000000000000000, 17
  feq.d a2, f12, f14
  CHECK a2, 1, 18
  mv sp, s2
  .option pop

  // ---- Load-to-use: FLD -> FADD -> FSD -> FLD chain -----------------------------------------
  li t0, 0x3ff0000000000000
  fmv.d.x f1, t0
  fsd f1, 64(s0)
  li t3, 64
20:
  fld f2, 64(s0)
  fadd.d f2, f2, f1
  fsd f2, 64(s0)
  addi t3, t3, -1
  bnez t3, 20b
  ld a2, 64(s0)
  CHECK a2, 0x4050400000000000, 19

  // ---- Strided copy over 8 KiB: FLD/FSD and FLW/FSW, then integer readback ------------------
  la s3, big
  li t3, 1024
  li t0, 0x3ff0000000000000
  fmv.d.x f1, t0
  fmv.d.x f2, zero
21:
  fadd.d f2, f2, f1
  fsd f2, 0(s3)
  addi s3, s3, 8
  addi t3, t3, -1
  bnez t3, 21b
  la s3, big
  la s4, big2
  li t3, 512
22:
  fld f3, 8(s3)
  flw f4, 0(s3)
  fsd f3, 0(s4)
  fsw f4, 8(s4)
  addi s3, s3, 16
  addi s4, s4, 16
  addi t3, t3, -1
  bnez t3, 22b
  la s4, big2
  ld a2, 0(s4)
  CHECK a2, 0x4000000000000000, 20
  lwu a2, 8(s4)
  CHECK a2, 0, 21
  li t0, 8176
  add s4, s4, t0
  ld a2, 0(s4)
  CHECK a2, 0x4090000000000000, 22
  TEST_PASS

  .data
  .align 12
buf:
  .space 4096
big:
  .space 8192
big2:
  .space 8192
