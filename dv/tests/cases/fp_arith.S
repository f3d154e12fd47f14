// Floating-point arithmetic of the F and D extensions: FADD, FSUB, FMUL, FDIV, FSQRT, FMADD,
// FMSUB, FNMSUB and FNMADD in single and double precision (ISA specification, F and D
// extensions; IEEE 754-2008 for the results and exception flags).
//   1. Hand-checked cases: results and fflags that follow from IEEE 754 (exact sums, infinity
//      and canonical NaN from division by zero, invalid operations, rounding of 1/3, overflow,
//      the halfway subnormal, the sign of an exact zero under RDN).
//   2. Every pair of 16 special and ordinary operands (zeros, one, pi, 0.1, largest finite,
//      smallest normal, subnormals, infinities, quiet and signalling NaNs, 2^64) under RNE.
//   3. 32 operand triples (ties, overflow and underflow boundaries, random significands at
//      ordinary, huge and tiny exponents) under each static rounding mode and under the dynamic
//      mode with frm set to each of the five modes.
//   4. Accrual of fflags over several operations.
// Every result register and every fflags value (read and cleared after each operation) is
// compared with Spike by the commit scoreboard; results are also stored to memory.
#include "elm_test.h"

// The fflags value of the last operation into a1, fflags cleared.
  .macro FLAGS
  csrrw a1, fflags, zero
  .endm

// Hand-checked binary operation on bit patterns a and b (NaN-boxed for single precision).
  .macro FCHK2 op, a, b, rm, res, flags, code
  li t0, \a
  fmv.d.x ft0, t0
  li t0, \b
  fmv.d.x ft1, t0
  \op ft2, ft0, ft1, \rm
  FLAGS
  fmv.x.d a2, ft2
  CHECK a2, \res, \code
  CHECK a1, \flags, \code
  .endm

  .macro FCHK1 op, a, rm, res, flags, code
  li t0, \a
  fmv.d.x ft0, t0
  \op ft2, ft0, \rm
  FLAGS
  fmv.x.d a2, ft2
  CHECK a2, \res, \code
  CHECK a1, \flags, \code
  .endm

  .macro FCHK3 op, a, b, c, rm, res, flags, code
  li t0, \a
  fmv.d.x ft0, t0
  li t0, \b
  fmv.d.x ft1, t0
  li t0, \c
  fmv.d.x ft3, t0
  \op ft2, ft0, ft1, ft3, \rm
  FLAGS
  fmv.x.d a2, ft2
  CHECK a2, \res, \code
  CHECK a1, \flags, \code
  .endm

// Every ordered pair of the n entries (sz bytes each) of table tab, with c as third operand
// of an FMA (c_reg holds it; unused by two-operand ops).
  .macro PAIRS ld, st, op, tab, n, sz, rm, three=0
  la t1, \tab
  la a5, out
  li t3, \n
10:
  la t2, \tab
  li t4, \n
11:
  \ld ft0, 0(t1)
  \ld ft1, 0(t2)
  .if \three
  \op ft2, ft0, ft1, fs0, \rm
  .else
  \op ft2, ft0, ft1, \rm
  .endif
  FLAGS
  \st ft2, 0(a5)
  addi a5, a5, 8
  addi t2, t2, \sz
  addi t4, t4, -1
  bnez t4, 11b
  addi t1, t1, \sz
  addi t3, t3, -1
  bnez t3, 10b
  .endm

// One-operand operation over the n entries of table tab.
  .macro UNARY ld, st, op, tab, n, sz, rm
  la t1, \tab
  la a5, out
  li t3, \n
12:
  \ld ft0, 0(t1)
  \op ft2, ft0, \rm
  FLAGS
  \st ft2, 0(a5)
  addi a5, a5, 8
  addi t1, t1, \sz
  addi t3, t3, -1
  bnez t3, 12b
  .endm

// The 32 triples of tables p_a, p_b, p_c (p = rd or rs): ops of 1, 2 or 3 operands.
  .macro TRIPLES ld, st, op, p, sz, nops, rm
  la t1, \p\()_a
  la t2, \p\()_b
  la t3, \p\()_c
  la a5, out
  li t4, 32
13:
  \ld ft0, 0(t1)
  \ld ft1, 0(t2)
  \ld ft3, 0(t3)
  .if \nops == 1
  \op ft2, ft0, \rm
  .elseif \nops == 2
  \op ft2, ft0, ft1, \rm
  .else
  \op ft2, ft0, ft1, ft3, \rm
  .endif
  FLAGS
  \st ft2, 0(a5)
  addi a5, a5, 8
  addi t1, t1, \sz
  addi t2, t2, \sz
  addi t3, t3, \sz
  addi t4, t4, -1
  bnez t4, 13b
  .endm

// TRIPLES under the five static rounding modes, then the dynamic mode with frm = 0..4.
  .macro ALLRM ld, st, op, p, sz, nops
  .irp rm, rne, rtz, rdn, rup, rmm
  TRIPLES \ld, \st, \op, \p, \sz, \nops, \rm
  .endr
  li s5, 0
20:
  fsrm s5
  TRIPLES \ld, \st, \op, \p, \sz, \nops, dyn
  addi s5, s5, 1
  li t0, 5
  bne s5, t0, 20b
  fsrm zero
  .endm

  TEST_BEGIN
  call elm_fp_enable

  // ---- 1. Hand-checked cases ---------------------------------------------------------------
  FCHK2 fadd.d, 0x3ff0000000000000, 0x4000000000000000, rne, 0x4008000000000000, 0, 1
  FCHK2 fdiv.d, 0x3ff0000000000000, 0x0000000000000000, rne, 0x7ff0000000000000, 0x08, 2
  FCHK2 fdiv.d, 0x8000000000000000, 0x0000000000000000, rne, 0x7ff8000000000000, 0x10, 3
  FCHK1 fsqrt.d, 0xbff0000000000000, rne, 0x7ff8000000000000, 0x10, 4
  FCHK1 fsqrt.d, 0x8000000000000000, rne, 0x8000000000000000, 0, 5
  FCHK2 fdiv.d, 0x3ff0000000000000, 0x4008000000000000, rne, 0x3fd5555555555555, 0x01, 6
  FCHK2 fdiv.d, 0x3ff0000000000000, 0x4008000000000000, rup, 0x3fd5555555555556, 0x01, 7
  FCHK2 fmul.d, 0x7fefffffffffffff, 0x4000000000000000, rne, 0x7ff0000000000000, 0x05, 8
  FCHK2 fmul.d, 0x7fefffffffffffff, 0x4000000000000000, rtz, 0x7fefffffffffffff, 0x05, 9
  FCHK2 fmul.d, 0x0000000000000001, 0x3fe0000000000000, rne, 0x0000000000000000, 0x03, 10
  FCHK2 fmul.d, 0x0000000000000001, 0x3fe0000000000000, rup, 0x0000000000000001, 0x03, 11
  FCHK3 fmadd.d, 0x3ff0000000000000, 0x3ff0000000000000, 0xbff0000000000000, rne, 0, 0, 12
  FCHK3 fmadd.d, 0x3ff0000000000000, 0x3ff0000000000000, 0xbff0000000000000, rdn, 0x8000000000000000, 0, 13
  FCHK2 fadd.s, 0xffffffff3f800000, 0xffffffff40000000, rne, 0xffffffff40400000, 0, 14
  FCHK1 fsqrt.s, 0xffffffff40800000, rne, 0xffffffff40000000, 0, 15
  FCHK2 fadd.d, 0x7ff0000000000001, 0x3ff0000000000000, rne, 0x7ff8000000000000, 0x10, 16
  FCHK2 fmul.d, 0x7ff0000000000000, 0x0000000000000000, rne, 0x7ff8000000000000, 0x10, 17
  FCHK3 fmadd.d, 0x7ff0000000000000, 0x0000000000000000, 0x7ff8000000000000, rne, 0x7ff8000000000000, 0x10, 18
  FCHK2 fsub.d, 0x7ff0000000000000, 0x7ff0000000000000, rne, 0x7ff8000000000000, 0x10, 19
  FCHK3 fnmadd.d, 0x3ff0000000000000, 0x4000000000000000, 0x4008000000000000, rne, 0xc014000000000000, 0, 20
  FCHK3 fmsub.d, 0x4000000000000000, 0x4008000000000000, 0x3ff0000000000000, rne, 0x4014000000000000, 0, 21
  FCHK3 fnmsub.d, 0x4000000000000000, 0x4008000000000000, 0x3ff0000000000000, rne, 0xc014000000000000, 0, 22
  FCHK2 fdiv.s, 0xffffffff3f800000, 0xffffffff40400000, rne, 0xffffffff3eaaaaab, 0x01, 23
  FCHK2 fmul.s, 0xffffffff7f7fffff, 0xffffffff7f7fffff, rne, 0xffffffff7f800000, 0x05, 24
  FCHK2 fadd.d, 0x3ff0000000000000, 0x3ca0000000000000, rne, 0x3ff0000000000000, 0x01, 25
  FCHK2 fadd.d, 0x3ff0000000000000, 0x3ca0000000000000, rmm, 0x3ff0000000000001, 0x01, 26
  FCHK2 fadd.d, 0x3ff0000000000001, 0x3ca0000000000000, rne, 0x3ff0000000000002, 0x01, 27

  // ---- 2. Every pair of special and ordinary operands, RNE --------------------------------
  .irp op, fadd.d, fsub.d, fmul.d, fdiv.d
  PAIRS fld, fsd, \op, sp_d, 16, 8, rne
  .endr
  .irp op, fadd.s, fsub.s, fmul.s, fdiv.s
  PAIRS flw, fsw, \op, sp_s, 16, 4, rne
  .endr
  UNARY fld, fsd, fsqrt.d, sp_d, 16, 8, rne
  UNARY flw, fsw, fsqrt.s, sp_s, 16, 4, rne
  // FMA with the addend +0, -0, +inf and a quiet and a signalling NaN.
  la s6, sp_d
  .irp k, 0, 1, 10, 12, 13
  fld fs0, (8 * \k)(s6)
  .irp op, fmadd.d, fnmsub.d
  PAIRS fld, fsd, \op, sp_d, 16, 8, rne, 1
  .endr
  .endr
  la s6, sp_s
  .irp k, 0, 1, 10, 12, 13
  flw fs0, (4 * \k)(s6)
  .irp op, fmadd.s, fnmsub.s
  PAIRS flw, fsw, \op, sp_s, 16, 4, rne, 1
  .endr
  .endr
  // FMSUB and FNMADD with the addend -0.
  la s6, sp_d
  fld fs0, 8(s6)
  PAIRS fld, fsd, fmsub.d, sp_d, 16, 8, rne, 1
  PAIRS fld, fsd, fnmadd.d, sp_d, 16, 8, rne, 1
  la s6, sp_s
  flw fs0, 4(s6)
  PAIRS flw, fsw, fmsub.s, sp_s, 16, 4, rne, 1
  PAIRS flw, fsw, fnmadd.s, sp_s, 16, 4, rne, 1

  // ---- 3. Rounding: static and dynamic modes ----------------------------------------------
  .irp op, fadd.d, fsub.d, fmul.d, fdiv.d
  ALLRM fld, fsd, \op, rd, 8, 2
  .endr
  ALLRM fld, fsd, fsqrt.d, rd, 8, 1
  .irp op, fmadd.d, fmsub.d, fnmsub.d, fnmadd.d
  ALLRM fld, fsd, \op, rd, 8, 3
  .endr
  .irp op, fadd.s, fsub.s, fmul.s, fdiv.s
  ALLRM flw, fsw, \op, rs, 4, 2
  .endr
  ALLRM flw, fsw, fsqrt.s, rs, 4, 1
  .irp op, fmadd.s, fmsub.s, fnmsub.s, fnmadd.s
  ALLRM flw, fsw, \op, rs, 4, 3
  .endr

  // ---- 4. Accrual: DZ, NV, NX and OF from four operations, read once ------------------------
  csrw fflags, zero
  li t0, 0x3ff0000000000000
  fmv.d.x ft0, t0
  fmv.d.x ft1, zero
  li t0, 0x4008000000000000
  fmv.d.x ft3, t0
  li t0, 0x7fefffffffffffff
  fmv.d.x ft4, t0
  fdiv.d ft5, ft0, ft1
  csrr a1, fflags
  CHECK a1, 0x08, 30
  fdiv.d ft5, ft1, ft1
  fdiv.d ft6, ft0, ft3
  fadd.d ft7, ft4, ft4
  csrr a1, fcsr
  CHECK a1, 0x1d, 31
  fadd.d ft8, ft0, ft0
  csrr a1, fflags
  CHECK a1, 0x1d, 32
  csrw fflags, zero
  TEST_PASS

  .data
  .align 4
// Special and ordinary operands: +0, -0, 1, -1.5, pi, 0.1, largest finite, smallest normal,
// largest subnormal, -smallest subnormal, +inf, -inf, quiet NaN, signalling NaN, negative
// signalling NaN with a payload, 2^64.
sp_d:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0xbff8000000000000
  .dword 0x400921fb54442d18, 0x3fb999999999999a, 0x7fefffffffffffff, 0x0010000000000000
  .dword 0x000fffffffffffff, 0x8000000000000001, 0x7ff0000000000000, 0xfff0000000000000
  .dword 0x7ff8000000000000, 0x7ff0000000000001, 0xfff4000000000abc, 0x43f0000000000000
sp_s:
  .word 0x00000000, 0x80000000, 0x3f800000, 0xbfc00000
  .word 0x40490fdb, 0x3dcccccd, 0x7f7fffff, 0x00800000
  .word 0x007fffff, 0x80000001, 0x7f800000, 0xff800000
  .word 0x7fc00000, 0x7f800001, 0xffa00abc, 0x5f800000
// Operand triples for the rounding sweeps: first twelve are halfway cases, overflow and
// underflow boundaries and exact cancellations; the rest have random significands (fixed
// seed) at ordinary, huge and tiny exponents.
  .align 4
rd_a:
  .dword 0x3ff0000000000000, 0x3ff0000000000001, 0xbff0000000000000, 0x3ff0000000000000
  .dword 0x7fefffffffffffff, 0x0010000000000000, 0x0010000000000001, 0x4000000000000000
  .dword 0x3fb999999999999a, 0xc008000000000000, 0x000fffffffffffff, 0x7fe1ccf385ebc8a0
  .dword 0xc2047678448be04e, 0x3f088d32d10c07fc, 0xfab23a06357d63e1, 0x0320ec5c603ab88f
  .dword 0xbfa9800c82714a00, 0x7fc5fd67236e90c3, 0x42700b2676d46a53, 0x3de1735266dd621a
  .dword 0x801a3d6a53aaffc1, 0x7e0eb4f269c7053b, 0x40e3a06f68a03ce2, 0x8366f829763b7d50
  .dword 0x83fdcd13743cf375, 0xc226492dd3f1e6d1, 0x7df9b9be47f72101, 0x41d9741ce645607d
  .dword 0x40f8e353ac34114f, 0xc09329f42c261b0f, 0x409250a00a2d2a1f, 0xfab589c3e03eb40a
rd_b:
  .dword 0x3ca0000000000000, 0x3ca0000000000000, 0xbca0000000000000, 0x4008000000000000
  .dword 0x7fefffffffffffff, 0x3fe0000000000000, 0xbfe0000000000000, 0xc000000000000000
  .dword 0x4024000000000000, 0x401c000000000000, 0x3ff0000000000001, 0x4024000000000000
  .dword 0x41077b49a889d7a6, 0x3fdf8b962cfec6d7, 0x3dc99c6666247c65, 0xc1a91a941e21e4c2
  .dword 0xbecf0214a113b483, 0xc12e3309f2d2f471, 0x83558d35849d9f22, 0x423ef9610bf506bb
  .dword 0x7f95865ae9cbf1f1, 0x3e8168f5b1513217, 0xc2334c1a1c9a09a9, 0x3ea0431f0dd4f459
  .dword 0x3fbfd2e593c961b2, 0x7b59bfea902a0bb5, 0xbe4a7a7d8e025502, 0x3dafe20987d26d60
  .dword 0x3f77d8c54531669d, 0xc15d533fdc27f5fa, 0xc27006dbd968992b, 0xbeccc2c4c58ed800
rd_c:
  .dword 0x0000000000000000, 0x8000000000000000, 0x3ff0000000000000, 0xbff0000000000000
  .dword 0xffefffffffffffff, 0x8000000000000001, 0x0000000000000001, 0x4010000000000000
  .dword 0xbff0000000000000, 0x0000000000000000, 0x0000000000000003, 0xffe1ccf385ebc8a0
  .dword 0x0006366fe761d735, 0x00076ac94300b579, 0x40650482b831091f, 0x40fb32c9b9377b8f
  .dword 0x414d857f128c3242, 0xfa372df1b347ce86, 0xc21c018282144bed, 0x3e02ef8b793fb242
  .dword 0x83c0467fbacca54b, 0xc019e37d78c6eaa0, 0x3fcda89a77b54acc, 0x00074250a89643a6
  .dword 0xbf270a173a2f3a6e, 0xc2308abdbdd2cea5, 0xbfaf0aab0a4074c0, 0xc14f6e15203f9bdc
  .dword 0xf847807c56e6c651, 0xbfc4c2a7c83e137f, 0xbe041b5bf33b4a6d, 0x3fa6bbb020ec79e3
rs_a:
  .word 0x3f800000, 0x3f800001, 0xbf800000, 0x3f800000
  .word 0x7f7fffff, 0x00800000, 0x00800001, 0x40000000
  .word 0x3dcccccd, 0xc0400000, 0x007fffff, 0x7f61b1e6
  .word 0x3ef06f1d, 0xc9a1b000, 0xfe38aa0f, 0xc7d927a4
  .word 0x421d6b2a, 0x3e50343c, 0x36a264ed, 0xfa725d9d
  .word 0xb5ca1ad9, 0xc06bf1b8, 0xb7862a46, 0xbb9b13af
  .word 0xc3bffd80, 0x760bc6aa, 0x0064a3d8, 0x066ce2ba
  .word 0x002b9e96, 0xbd64670d, 0x0060e047, 0x81f3e956
rs_b:
  .word 0x33800000, 0x33800000, 0xb3800000, 0x40400000
  .word 0x7f7fffff, 0x3f000000, 0xbf000000, 0xc0000000
  .word 0x41200000, 0x40e00000, 0x3f800001, 0x41200000
  .word 0xf2be5bd7, 0x43a194a9, 0x412a3409, 0xc475d5b7
  .word 0xbd6c40f8, 0xc562d4c6, 0xb5ced459, 0xbcdc8e5b
  .word 0x41997493, 0x43499e59, 0x430d3552, 0x74e5423b
  .word 0xc306f539, 0x40f9093a, 0xb9369b06, 0x387e9a53
  .word 0xb9346357, 0xc09f3047, 0xc93ca300, 0xc30041b9
rs_c:
  .word 0x00000000, 0x80000000, 0x3f800000, 0xbf800000
  .word 0xff7fffff, 0x80000001, 0x00000001, 0x40800000
  .word 0xbf800000, 0x00000000, 0x00000003, 0xff61b1e6
  .word 0x73a961ad, 0x06986f0f, 0x42f53894, 0x02790ffc
  .word 0x05912b22, 0x46fbb2a0, 0x73a51e2a, 0x8042c4b7
  .word 0x426c640c, 0x3d4544c1, 0xc32e0331, 0xbe717f46
  .word 0x83b756b4, 0xfb954cb8, 0x42b5b8c2, 0x3f4ada26
  .word 0x3642a9a4, 0x7a6758cc, 0x0060553f, 0x3bfb67b2
  .align 4
out:
  .space 2048
