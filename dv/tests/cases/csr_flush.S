// CSR writes and the instructions right after them (doc/units/commit.rst, "CSR execution"):
// every younger instruction sees the new CSR value, whether or not the write flushes the
// pipeline. A dynamic-rounding FDIV.D right behind an FSRM/FSCSR (it can issue before the CSR
// instruction reaches the ROB head) rounds with the new frm; an FP instruction right behind a
// write of mstatus.FS = Off is illegal (cause 2); an interrupt enabled by a write of mie is
// taken before the next instruction; a trap right behind a write of mtvec uses the new vector,
// an MRET right behind a write of mepc returns there; mscratch, sscratch, mtval, stval and
// sepc read back what was written (sepc bit 0 reads zero). Spike gives the expected trace;
// the checks below use values from the ISA specification (1/3 in binary64: RNE and RDN give
// 0x3FD5555555555555, RUP 0x3FD5555555555556).
#include "elm_test.h"
  TEST_BEGIN
  call elm_fp_enable
  SET_MTVEC handler
  li s11, 0
  li t0, 0x3ff0000000000000
  fmv.d.x f2, t0
  li t0, 0x4008000000000000
  fmv.d.x f3, t0
  // frm: round up, then down, then up again through fcsr.
  li t1, 3
  fsrm t1
  fdiv.d f4, f2, f3, dyn
  fmv.x.d a1, f4
  CHECK a1, 0x3FD5555555555556, 1
  li t1, 2
  fsrm t1
  fdiv.d f5, f2, f3, dyn
  fmv.x.d a1, f5
  CHECK a1, 0x3FD5555555555555, 2
  li t1, 0x60
  fscsr t1
  fdiv.d f6, f2, f3, dyn
  fmv.x.d a1, f6
  CHECK a1, 0x3FD5555555555556, 3
  fsflags x0
  // mstatus.FS = Off: the next FP instruction is illegal; FS = Initial again afterwards.
  li t0, 0x6000
  csrc mstatus, t0
fp_off:
  fadd.d f7, f2, f3
  CHECK_TRAP 2, fp_off, 4
  CHECK s11, 1, 5
  li t0, 0x2000
  csrs mstatus, t0
  fadd.d f7, f2, f3
  fmv.x.d a1, f7
  CHECK a1, 0x4010000000000000, 6
  // Registers that do not flush: written and read back right away, with dependent ALU work.
  li a0, 0x1111
  csrw mscratch, a0
  csrr a1, mscratch
  addi a2, a1, 1
  csrw sscratch, a2
  csrr a3, sscratch
  addi a3, a3, 1
  csrw mtval, a3
  csrr a4, mtval
  CHECK a4, 0x1113, 7
  csrw stval, a4
  csrr a5, stval
  CHECK a5, 0x1113, 8
  li a0, 0x80001235
  csrw sepc, a0
  csrr a1, sepc
  CHECK a1, 0x80001234, 9
  csrrw a2, mscratch, x0
  CHECK a2, 0x1111, 10
  // mtvec written right before an ECALL: the trap goes to the new vector.
  li s7, 0
  la t0, handler2
  csrw mtvec, t0
  ecall
  CHECK s7, 0x55, 11
  SET_MTVEC handler
  // mepc written right before an MRET (MPP = M): it returns to the new mepc.
  li t0, 0x1800
  csrs mstatus, t0
  la t0, after_mret
  csrw mepc, t0
  mret
  TEST_FAIL 12
after_mret:
  // An interrupt enabled by a write of mie is taken before the next instruction: SSIP is
  // pending (set by software, not delegated), mstatus.MIE is set, then mie.SSIE is written.
  la t0, irq_handler
  csrw mtvec, t0
  li s8, 0
  li t0, 2
  csrs mip, t0
  csrsi mstatus, 8
  li t0, 2
  csrs mie, t0
irq_next:
  li a3, 7
  csrci mstatus, 8
  csrc mie, t0
  li t4, 0x8000000000000001
  bne s8, t4, 90f
  la t4, irq_next
  bne s9, t4, 91f
  CHECK a3, 7, 13
  TEST_PASS
90:
  TEST_FAIL 14
91:
  TEST_FAIL 15

  TRAP_SKIP_HANDLER handler, 0

  // ECALL handler at the rewritten mtvec: marks s7 and resumes after the ECALL.
  .align 2
handler2:
  li s7, 0x55
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret

  // Interrupt handler: records mcause and mepc, clears SSIP, returns.
  .align 2
irq_handler:
  csrr s8, mcause
  csrr s9, mepc
  li t5, 2
  csrc mip, t5
  mret
