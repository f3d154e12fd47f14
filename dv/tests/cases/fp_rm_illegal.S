// Reserved rounding modes (ISA specification, F extension, rounding mode field): an FP
// instruction whose rm field is 101 or 110, or 111 (dynamic) while frm holds 101, 110 or 111,
// raises an illegal-instruction exception (cause 2) without writing its destination or fflags.
// Covered per execution pipe: FMA (FADD.D, FMADD.D, FMUL.S), add/convert (FCVT.W.D,
// FCVT.S.D, FCVT.D.L), divide/square root (FDIV.D, FSQRT.S). Instructions without an rm field
// (FSGNJ, FMIN, FEQ, FMV) execute normally with a reserved frm. mtval is
// implementation-defined for this exception and is not read.
#include "elm_test.h"
  TEST_BEGIN
  call elm_fp_enable
  SET_MTVEC handler
  li s11, 0
  li t0, 0x3ff0000000000000
  fmv.d.x f2, t0
  li t0, 0x4000000000000000
  fmv.d.x f3, t0
  fmv.d.x f4, t0
  li t0, 0x1234
  fmv.d.x f1, t0
  // Static rm 101 and 110.
  .irp rm, 5, 6
t_fadd_\rm:
  .insn r 0x53, \rm, 0x01, f1, f2, f3
  CHECK_TRAP 2, t_fadd_\rm, 1
t_fmadd_\rm:
  .insn r4 0x43, \rm, 1, f1, f2, f3, f4
  CHECK_TRAP 2, t_fmadd_\rm, 2
t_fmuls_\rm:
  .insn r 0x53, \rm, 0x08, f1, f2, f3
  CHECK_TRAP 2, t_fmuls_\rm, 3
t_fcvtwd_\rm:
  .insn r 0x53, \rm, 0x61, a2, f2, x0
  CHECK_TRAP 2, t_fcvtwd_\rm, 4
t_fcvtsd_\rm:
  .insn r 0x53, \rm, 0x20, f1, f2, x1
  CHECK_TRAP 2, t_fcvtsd_\rm, 5
t_fcvtdl_\rm:
  .insn r 0x53, \rm, 0x69, f1, a3, x2
  CHECK_TRAP 2, t_fcvtdl_\rm, 6
t_fdiv_\rm:
  .insn r 0x53, \rm, 0x0d, f1, f2, f3
  CHECK_TRAP 2, t_fdiv_\rm, 7
t_fsqrts_\rm:
  .insn r 0x53, \rm, 0x2c, f1, f2, x0
  CHECK_TRAP 2, t_fsqrts_\rm, 8
  .endr
  CHECK s11, 16, 9
  csrr a1, fflags
  CHECK a1, 0, 10
  fmv.x.d a2, f1
  CHECK a2, 0x1234, 11
  // Dynamic rm with frm = 101, 110, 111.
  .irp frm, 5, 6, 7
  li t0, \frm
  fsrm t0
  frrm a2
  CHECK a2, \frm, 12
d_fadd_\frm:
  fadd.d f1, f2, f3, dyn
  CHECK_TRAP 2, d_fadd_\frm, 13
d_fmadd_\frm:
  fmadd.d f1, f2, f3, f4, dyn
  CHECK_TRAP 2, d_fmadd_\frm, 14
d_fcvt_\frm:
  fcvt.w.d a2, f2, dyn
  CHECK_TRAP 2, d_fcvt_\frm, 15
d_fcvtsd_\frm:
  fcvt.s.d f1, f2, dyn
  CHECK_TRAP 2, d_fcvtsd_\frm, 16
d_fdiv_\frm:
  fdiv.d f1, f2, f3, dyn
  CHECK_TRAP 2, d_fdiv_\frm, 17
d_fsqrt_\frm:
  fsqrt.d f1, f2, dyn
  CHECK_TRAP 2, d_fsqrt_\frm, 18
  // No rm field: no trap.
  fsgnjn.d f5, f2, f3
  fmin.d f6, f2, f3
  feq.d a2, f2, f2
  CHECK a2, 1, 19
  fmv.x.d a2, f6
  CHECK a2, 0x3ff0000000000000, 20
  .endr
  CHECK s11, 34, 21
  fmv.x.d a2, f1
  CHECK a2, 0x1234, 22
  csrr a1, fflags
  CHECK a1, 0, 23
  // A valid static rm still executes while frm is reserved.
  fadd.d f7, f2, f3, rne
  fmv.x.d a2, f7
  CHECK a2, 0x4008000000000000, 24
  fsrm zero
  TEST_PASS

  TRAP_SKIP_HANDLER handler, 0
