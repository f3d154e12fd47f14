// Floating-point state: the FPU enable (mstatus.FS), the fcsr fields frm and fflags, and the
// compressed double-precision loads and stores C.FLD, C.FSD, C.FLDSP, C.FSDSP with FMV.X.D and
// FMV.D.X moves (F and D extensions, C extension).
#include "elm_test.h"
  TEST_BEGIN
  mv s7, ra
  call elm_fp_enable
  mv ra, s7
  csrwi fcsr, 0
  csrwi frm, 3
  csrr s4, fcsr
  CHECK s4, 0x60, 1
  csrwi fflags, 0x1f
  csrr s4, fcsr
  CHECK s4, 0x7f, 2
  csrrci s4, fflags, 0x3
  CHECK s4, 0x1f, 3
  csrr s4, fcsr
  CHECK s4, 0x7c, 4
  csrwi fcsr, 0
  .option push
  .option rvc
  li a0, 0x400921fb54442d18
  fmv.d.x f8, a0
  c.addi16sp sp, -64
  c.fsdsp f8, 32(sp)
  c.fldsp f9, 32(sp)
  fmv.x.d a1, f9
  CHECK a1, 0x400921fb54442d18, 5
  c.addi16sp sp, 64
  la s0, buf
  c.fsd f8, 24(s0)
  c.fld f10, 24(s0)
  fmv.x.d a1, f10
  CHECK a1, 0x400921fb54442d18, 6
  ld a1, 24(s0)
  CHECK a1, 0x400921fb54442d18, 7
  .option pop
  TEST_PASS

  .data
  .align 4
buf:
  .space 64
