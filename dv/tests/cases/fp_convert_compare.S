// Floating-point conversions, moves, sign injection, minimum and maximum, comparisons and
// classification in single and double precision (ISA specification, F and D extensions:
// FCVT, FMV, FSGNJ, FMIN/FMAX, FEQ/FLT/FLE, FCLASS; NaN boxing and the canonical NaN).
//   1. Hand-checked cases from the specification: saturation of out-of-range and NaN inputs of
//      FCVT to integers with NV, FCVT.W sign extension, FMIN of -0 and +0, FMIN/FMAX of a NaN
//      and a number, quiet FEQ against signalling FLT on a quiet NaN, FCLASS bits, FMV.X.W sign
//      extension, a single-precision operand that is not NaN-boxed read as the canonical NaN.
//   2. FCVT between FP and W, WU, L, LU (both directions) and between S and D, over tables of
//      halfway, boundary, out-of-range and special values, under each static rounding mode and
//      under the dynamic mode with frm set to each of the five modes.
//   3. Every ordered pair of 16 operands for FSGNJ, FSGNJN, FSGNJX, FMIN, FMAX, FEQ, FLT, FLE,
//      and FCLASS, FMV.X.W/D of each.
//   4. NaN boxing: registers with bits 63:32 not all ones used by single-precision operations.
// Every result register and every fflags value (read and cleared after each operation) is
// compared with Spike by the commit scoreboard; FP results are also stored to memory.
#include "elm_test.h"

  .macro FLAGS
  csrrw a1, fflags, zero
  .endm

// op on the n entries of table tab (sz bytes each): kind f2i (FP to integer register), i2f
// (integer to FP), f2f (FP to FP), with rounding mode rm ("none": the form has no rm).
  .macro CONV ld, op, tab, n, sz, kind, rm
  la t1, \tab
  la a5, out
  li t3, \n
10:
  .ifc \kind, i2f
  \ld a3, 0(t1)
  .ifc \rm, none
  \op ft2, a3
  .else
  \op ft2, a3, \rm
  .endif
  .else
  \ld ft0, 0(t1)
  .ifc \kind, f2i
  .ifc \rm, none
  \op a2, ft0
  .else
  \op a2, ft0, \rm
  .endif
  .else
  .ifc \rm, none
  \op ft2, ft0
  .else
  \op ft2, ft0, \rm
  .endif
  .endif
  .endif
  FLAGS
  .ifc \kind, f2i
  sd a2, 0(a5)
  .else
  fsd ft2, 0(a5)
  .endif
  addi a5, a5, 8
  addi t1, t1, \sz
  addi t3, t3, -1
  bnez t3, 10b
  .endm

// CONV under the five static rounding modes, then dynamic with frm = 0..4.
  .macro CONV_ALLRM ld, op, tab, n, sz, kind
  .irp rm, rne, rtz, rdn, rup, rmm
  CONV \ld, \op, \tab, \n, \sz, \kind, \rm
  .endr
  li s5, 0
20:
  fsrm s5
  CONV \ld, \op, \tab, \n, \sz, \kind, dyn
  addi s5, s5, 1
  li t0, 5
  bne s5, t0, 20b
  fsrm zero
  .endm

// Every ordered pair of the 16 entries of tab: FP result (kind f) or integer result (kind x).
  .macro PAIRS ld, op, tab, sz, kind
  la t1, \tab
  la a5, out
  li t3, 16
11:
  la t2, \tab
  li t4, 16
12:
  \ld ft0, 0(t1)
  \ld ft1, 0(t2)
  .ifc \kind, x
  \op a2, ft0, ft1
  .else
  \op ft2, ft0, ft1
  .endif
  FLAGS
  .ifc \kind, x
  sd a2, 0(a5)
  .else
  fsd ft2, 0(a5)
  .endif
  addi a5, a5, 8
  addi t2, t2, \sz
  addi t4, t4, -1
  bnez t4, 12b
  addi t1, t1, \sz
  addi t3, t3, -1
  bnez t3, 11b
  .endm

// Hand check: FP-to-integer op on bit pattern a; integer result res and flags.
  .macro XCHK op, a, rm, res, flags, code
  li t0, \a
  fmv.d.x ft0, t0
  .ifc \rm, none
  \op a2, ft0
  .else
  \op a2, ft0, \rm
  .endif
  FLAGS
  CHECK a2, \res, \code
  CHECK a1, \flags, \code
  .endm

// Hand check: two FP operands, integer result (compare) or FP result (kind f).
  .macro PCHK op, a, b, kind, res, flags, code
  li t0, \a
  fmv.d.x ft0, t0
  li t0, \b
  fmv.d.x ft1, t0
  .ifc \kind, x
  \op a2, ft0, ft1
  .else
  \op ft2, ft0, ft1
  fmv.x.d a2, ft2
  .endif
  FLAGS
  CHECK a2, \res, \code
  CHECK a1, \flags, \code
  .endm

  TEST_BEGIN
  call elm_fp_enable

  // ---- 1. Hand-checked cases ---------------------------------------------------------------
  XCHK fcvt.w.d, 0x7ff8000000000000, rne, 0x7fffffff, 0x10, 1
  XCHK fcvt.w.d, 0xfff0000000000000, rne, 0xffffffff80000000, 0x10, 2
  XCHK fcvt.wu.d, 0xbff0000000000000, rne, 0, 0x10, 3
  XCHK fcvt.wu.d, 0x41f0000000000000, rne, 0xffffffffffffffff, 0x10, 4
  XCHK fcvt.l.d, 0x43e0000000000000, rne, 0x7fffffffffffffff, 0x10, 5
  XCHK fcvt.lu.d, 0xbfe0000000000000, rne, 0, 0x01, 6
  XCHK fcvt.w.d, 0x4004000000000000, rne, 2, 0x01, 7
  XCHK fcvt.w.d, 0x4004000000000000, rmm, 3, 0x01, 8
  XCHK fcvt.w.d, 0xc004000000000000, rdn, 0xfffffffffffffffd, 0x01, 9
  XCHK fcvt.wu.d, 0x41effffffff00000, rtz, 0xffffffffffffffff, 0x01, 10
  XCHK fclass.d, 0x8000000000000000, none, 0x008, 0, 11
  XCHK fclass.d, 0x7ff0000000000001, none, 0x100, 0, 12
  XCHK fclass.d, 0x000fffffffffffff, none, 0x020, 0, 13
  XCHK fclass.s, 0xffffffffff800000, none, 0x001, 0, 14
  XCHK fclass.s, 0x000000003f800000, none, 0x200, 0, 15
  XCHK fmv.x.w, 0x00000000bf800000, none, 0xffffffffbf800000, 0, 16
  PCHK fmin.d, 0x8000000000000000, 0x0000000000000000, f, 0x8000000000000000, 0, 17
  PCHK fmax.d, 0x8000000000000000, 0x0000000000000000, f, 0x0000000000000000, 0, 18
  PCHK fmin.d, 0x7ff8000000000000, 0x3ff0000000000000, f, 0x3ff0000000000000, 0, 19
  PCHK fmax.d, 0x7ff0000000000001, 0x7ff8000000000000, f, 0x7ff8000000000000, 0x10, 20
  PCHK feq.d, 0x7ff8000000000000, 0x7ff8000000000000, x, 0, 0, 21
  PCHK flt.d, 0x7ff8000000000000, 0x3ff0000000000000, x, 0, 0x10, 22
  PCHK feq.d, 0x7ff0000000000001, 0x3ff0000000000000, x, 0, 0x10, 23
  PCHK fle.d, 0x8000000000000000, 0x0000000000000000, x, 1, 0, 24
  PCHK fsgnjn.d, 0x7ff0000000000001, 0x7ff0000000000001, f, 0xfff0000000000001, 0, 25
  PCHK fadd.s, 0x000000003f800000, 0xffffffff3f800000, f, 0xffffffff7fc00000, 0, 26
  PCHK fsgnj.s, 0x000000003f800000, 0xffffffffbf800000, f, 0xffffffffffc00000, 0, 27
  PCHK fmin.s, 0x000000003f800000, 0xffffffff40000000, f, 0xffffffff40000000, 0, 28
  li t0, 0xffffffff7f800001
  fmv.d.x ft0, t0
  fcvt.d.s ft1, ft0
  FLAGS
  fmv.x.d a2, ft1
  CHECK a2, 0x7ff8000000000000, 29
  CHECK a1, 0x10, 29
  XCHK fmv.x.d, 0x0123456789abcdef, none, 0x0123456789abcdef, 0, 30
  li t0, 0x00000000deadbeef
  fmv.w.x ft0, t0
  fmv.x.d a2, ft0
  CHECK a2, 0xffffffffdeadbeef, 31
  li t0, 0x4004000000000000
  fmv.d.x ft0, t0
  fcvt.s.d ft1, ft0
  fmv.x.d a2, ft1
  CHECK a2, 0xffffffff40200000, 32
  li t0, -7
  fcvt.d.l ft1, t0
  fmv.x.d a2, ft1
  CHECK a2, 0xc01c000000000000, 33
  li t0, 0x1234567
  fcvt.s.w ft1, t0, rtz
  FLAGS
  fmv.x.d a2, ft1
  CHECK a2, 0xffffffff4b91a2b3, 34
  CHECK a1, 0x01, 34

  // ---- 2. Conversions under every rounding mode --------------------------------------------
  .irp op, fcvt.w.d, fcvt.wu.d, fcvt.l.d, fcvt.lu.d
  CONV_ALLRM fld, \op, cv_d, 28, 8, f2i
  .endr
  .irp op, fcvt.w.s, fcvt.wu.s, fcvt.l.s, fcvt.lu.s
  CONV_ALLRM flw, \op, cv_s, 28, 4, f2i
  .endr
  .irp op, fcvt.s.w, fcvt.s.wu, fcvt.s.l, fcvt.s.lu, fcvt.d.l, fcvt.d.lu
  CONV_ALLRM ld, \op, iv, 16, 8, i2f
  .endr
  .irp op, fcvt.d.w, fcvt.d.wu
  CONV ld, \op, iv, 16, 8, i2f, none
  .endr
  CONV_ALLRM fld, fcvt.s.d, cv_d, 28, 8, f2f
  CONV_ALLRM fld, fcvt.s.d, rd_x, 16, 8, f2f
  CONV flw, fcvt.d.s, cv_s, 28, 4, f2f, none
  // FCLASS and the moves to integer registers over the conversion tables.
  CONV fld, fclass.d, cv_d, 28, 8, f2i, none
  CONV flw, fclass.s, cv_s, 28, 4, f2i, none
  CONV fld, fmv.x.d, cv_d, 28, 8, f2i, none
  CONV flw, fmv.x.w, cv_s, 28, 4, f2i, none
  CONV ld, fmv.d.x, iv, 16, 8, i2f, none
  CONV ld, fmv.w.x, iv, 16, 8, i2f, none

  // ---- 3. Sign injection, minimum and maximum, comparisons: every pair ---------------------
  .irp op, fsgnj.d, fsgnjn.d, fsgnjx.d, fmin.d, fmax.d
  PAIRS fld, \op, cm_d, 8, f
  .endr
  .irp op, feq.d, flt.d, fle.d
  PAIRS fld, \op, cm_d, 8, x
  .endr
  .irp op, fsgnj.s, fsgnjn.s, fsgnjx.s, fmin.s, fmax.s
  PAIRS flw, \op, cm_s, 4, f
  .endr
  .irp op, feq.s, flt.s, fle.s
  PAIRS flw, \op, cm_s, 4, x
  .endr
  CONV fld, fclass.d, cm_d, 16, 8, f2i, none
  CONV flw, fclass.s, cm_s, 16, 4, f2i, none

  // ---- 4. NaN boxing: operands loaded with FLD, only the first is properly boxed -----------
  .irp op, fadd.s, fmul.s, fsgnj.s, fsgnjx.s, fmin.s, fmax.s
  PAIRS fld, \op, nb, 8, f
  .endr
  .irp op, feq.s, flt.s, fle.s
  PAIRS fld, \op, nb, 8, x
  .endr
  CONV fld, fclass.s, nb, 16, 8, f2i, none
  CONV fld, fmv.x.w, nb, 16, 8, f2i, none
  CONV fld, fcvt.d.s, nb, 16, 8, f2f, none
  CONV fld, fcvt.w.s, nb, 16, 8, f2i, rtz
  CONV fld, fsqrt.s, nb, 16, 8, f2f, rne
  // FSW stores bits 31:0 whatever the upper bits hold.
  la t1, nb
  la a5, out
  li t3, 16
30:
  fld ft0, 0(t1)
  fsw ft0, 0(a5)
  lwu a2, 0(a5)
  addi t1, t1, 8
  addi a5, a5, 4
  addi t3, t3, -1
  bnez t3, 30b
  TEST_PASS

  .data
  .align 4
cv_d:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3fe0000000000000, 0xbfe0000000000000
  .dword 0x3ff8000000000000, 0xbff8000000000000, 0x4004000000000000, 0xc004000000000000
  .dword 0x3fdfffffffffffff, 0x41dfffffffe00000, 0x41e0000000000000, 0xc1e0000000000000
  .dword 0xc1e0000000200000, 0x41effffffff00000, 0x41f0000000000000, 0x43e0000000000000
  .dword 0xc3e0000000000000, 0x43f0000000000000, 0x4415af1d78b58c40, 0xbff0000000000000
  .dword 0x7ff0000000000000, 0xfff0000000000000, 0x7ff8000000000000, 0x7ff0000000000001
  .dword 0x0000000000000001, 0x8000000000000001, 0x7fefffffffffffff, 0x40c81cd6c8b43958
cv_s:
  .word 0x00000000, 0x80000000, 0x3f000000, 0xbf000000
  .word 0x3fc00000, 0xbfc00000, 0x40200000, 0xc0200000
  .word 0x3effffff, 0x4effffff, 0x4f000000, 0xcf000000
  .word 0xcf000001, 0x4f7fffff, 0x4f800000, 0x5f000000
  .word 0xdf000000, 0x5f800000, 0x60ad78ec, 0xbf800000
  .word 0x7f800000, 0xff800000, 0x7fc00000, 0x7f800001
  .word 0x00000001, 0x80000001, 0x7f7fffff, 0x4640e6b6
// Integers: zero, one, -1, 2^24+1, 2^53+1, the 64-bit and 32-bit extremes, random values.
iv:
  .dword 0x0000000000000000, 0x0000000000000001, 0xffffffffffffffff, 0x0000000001000001
  .dword 0x0020000000000001, 0x8000000000000000, 0x7fffffffffffffff, 0x0000000080000000
  .dword 0x00000000ffffffff, 0x123456789abcdef1, 0xfedcba9876543210, 0x000000007fffffff
  .dword 0xffffffff80000001, 0x0000000001234567, 0x00000000fffffffe, 0xffffffffff000001
// Comparison operands: zeros, one and its successor, the largest finite and subnormal numbers, infinities, quiet and signalling NaNs of both signs.
cm_d:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0xbff0000000000000
  .dword 0x3ff0000000000001, 0x7fefffffffffffff, 0xffefffffffffffff, 0x0000000000000001
  .dword 0xfff0000000000000, 0x7ff0000000000000, 0x7ff8000000000000, 0xfff8000000000000
  .dword 0x7ff0000000000001, 0x7ff8000000000123, 0x4000000000000000, 0x8000000000000001
// The same in single precision.
cm_s:
  .word 0x00000000, 0x80000000, 0x3f800000, 0xbf800000
  .word 0x3f800001, 0x7f7fffff, 0xff7fffff, 0x00000001
  .word 0xff800000, 0x7f800000, 0x7fc00000, 0xffc00000
  .word 0x7f800001, 0x7fc00123, 0x40000000, 0x80000001
// Single-precision register contents, most of them not NaN-boxed (bits 63:32 not all ones).
nb:
  .dword 0xffffffff3f800000, 0x000000003f800000, 0xfffffffe3f800000, 0x7fffffff40000000
  .dword 0xffffffff7f800001, 0x00000000ffc00000, 0xffffffffbf800000, 0x80000000ffffffff
  .dword 0xffffffff00000000, 0x0000000000000000, 0xffffffff7fc00000, 0xfffffffffffffffe
  .dword 0xffffffff80000001, 0xffffffff00800000, 0xffffffff7f7fffff, 0x3ff0000000000000
// Doubles that round to single precision at halfway points, at the overflow threshold and in the subnormal range.
rd_x:
  .dword 0x3ff0000010000000, 0x3ff0000010001000, 0xbff0000010000000, 0x3ff0000030000000
  .dword 0x47effffff0000000, 0x47efffffeffffff0, 0x48078287f49c4a1d, 0xc8078287f49c4a1d
  .dword 0x36a0000000000000, 0x3690000000000000, 0x3698000000000000, 0xb680000000000000
  .dword 0x380fffffbb1dd6a1, 0x3fb999999999999a, 0xbfb999999999999a, 0x366244ce242c5561
  .align 4
out:
  .space 2048
