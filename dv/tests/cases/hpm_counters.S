// Hardware performance counters (doc/registers.rst, "Hardware performance monitoring"),
// self-checking: Spike's counters 3..31 read zero, so its trace cannot give these values.
// mhpmevent3 = 11 (commit flush) counts a flush for every write of mstatus, frm, satp, mie and
// mideleg and none for mscratch, sscratch, mepc, sepc, mcause, mtval, stval, medeleg, mtvec,
// fflags and mcounteren (doc/units/commit.rst, "CSR execution"); mcountinhibit bit 3 stops it;
// mhpmevent is WARL (an event number above 11 reads 0); a written mhpmcounter reads back.
// mhpmevent4 = 2 (D-cache refill) counts at least 16 refills for 16 loads of untouched lines;
// mhpmevent5 = 3 (conditional mispredict) counts at least one on a data-dependent branch.
// hpmcounter3 from S needs mcounteren bit 3, from U also scounteren bit 3; otherwise it is an
// illegal instruction (cause 2), as are cycle reads with mcounteren.CY = 0.
#include "elm_test.h"

  // Flushes counted by mhpmcounter3 over the instructions between the two reads.
  .macro FLUSHES insn, n, expect, code
  csrr s0, mhpmcounter3
  .rept \n
  \insn
  .endr
  csrr s1, mhpmcounter3
  sub s2, s1, s0
  CHECK s2, \expect, \code
  .endm

  TEST_BEGIN
  // On Spike (marchid nonzero; this core's reads 0) the program ends at once: the runner needs
  // Spike to pass, and the checks are for the core only.
  csrr t0, marchid
  beqz t0, 0f
  TEST_PASS
0:
  call elm_fp_enable
  SET_MTVEC handler
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  csrw mcountinhibit, x0
  li t0, 11
  csrw mhpmevent3, t0
  li t0, 2
  csrw mhpmevent4, t0
  li t0, 3
  csrw mhpmevent5, t0
  csrr a1, mhpmevent3
  CHECK a1, 11, 1
  // Writes that do not flush.
  li t1, 0x80000000
  FLUSHES "csrw mscratch, t1", 8, 0, 2
  FLUSHES "csrw sscratch, t1", 4, 0, 3
  FLUSHES "csrw mepc, t1", 4, 0, 4
  FLUSHES "csrw sepc, t1", 4, 0, 5
  FLUSHES "csrw mtval, t1", 4, 0, 6
  FLUSHES "csrw stval, t1", 4, 0, 7
  FLUSHES "csrw mcause, x0", 4, 0, 8
  FLUSHES "csrw medeleg, x0", 4, 0, 9
  FLUSHES "csrw fflags, x0", 4, 0, 10
  FLUSHES "csrw mcounteren, x0", 4, 0, 11
  la t2, handler
  FLUSHES "csrw mtvec, t2", 4, 0, 12
  // Writes that flush.
  csrr t3, mstatus
  FLUSHES "csrw mstatus, t3", 8, 8, 13
  FLUSHES "csrw frm, x0", 4, 4, 14
  FLUSHES "csrw satp, x0", 4, 4, 15
  FLUSHES "csrw mie, x0", 4, 4, 16
  FLUSHES "csrw mideleg, x0", 4, 4, 17
  // mcountinhibit bit 3 stops counter 3.
  li t0, 8
  csrw mcountinhibit, t0
  FLUSHES "csrw mstatus, t3", 4, 0, 18
  csrw mcountinhibit, x0
  csrr a1, mcountinhibit
  CHECK a1, 0, 19
  // WARL event numbers, counter write and read-back.
  li t0, 99
  csrw mhpmevent6, t0
  csrr a1, mhpmevent6
  CHECK a1, 0, 20
  li t0, 1000
  csrw mhpmcounter6, t0
  csrr a1, mhpmcounter6
  CHECK a1, 1000, 21
  csrr a1, mhpmcounter11
  CHECK a1, 0, 22
  // D-cache refills: 16 loads of lines the program never touched.
  csrr s0, mhpmcounter4
  li t0, 0x80200000
  li t1, 16
1:
  ld t2, 0(t0)
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 1b
  fence
  csrr s1, mhpmcounter4
  sub s2, s1, s0
  li t4, 16
  bltu s2, t4, 92f
  // Conditional mispredicts: branch on the bits of an LFSR.
  csrr s0, mhpmcounter5
  li t0, 0xACE1
  li t1, 64
  li a2, 0
2:
  andi t2, t0, 1
  srli t0, t0, 1
  beqz t2, 3f
  li t3, 0xB400
  xor t0, t0, t3
  addi a2, a2, 1
3:
  addi t1, t1, -1
  bnez t1, 2b
  csrr s1, mhpmcounter5
  beq s1, s0, 93f
  // Counter enables from S and U: mcounteren = 8 (hpmcounter3 only), scounteren = 0.
  li t0, 8
  csrw mcounteren, t0
  csrw scounteren, x0
  li s11, 0
  la s7, 4f
  li a0, 0x0800
  la a1, s_reads
  j enter
4:
  CHECK s11, 1, 23
  CHECK a4, 1, 24
  li s11, 0
  la s7, 5f
  li a0, 0
  la a1, u_reads
  j enter
5:
  CHECK s11, 1, 25
  li t0, 8
  csrw scounteren, t0
  li s11, 0
  la s7, 6f
  li a0, 0
  la a1, u_reads
  j enter
6:
  CHECK s11, 0, 26
  TEST_PASS
92:
  TEST_FAIL 27
93:
  TEST_FAIL 28

  // Enter the mode given by MPP bits a0 at address a1.
enter:
  li t0, 0x1800
  csrc mstatus, t0
  csrs mstatus, a0
  csrw mepc, a1
  mret

  // S mode: hpmcounter3 is enabled, cycle is not (one trap); a4 = 1 when the read returned.
s_reads:
  li a4, 0
  csrr a3, hpmcounter3
  li a4, 1
  csrr a3, cycle
  ecall
  // U mode: one read of hpmcounter3 (a trap unless scounteren bit 3 is set).
u_reads:
  csrr a3, hpmcounter3
  ecall

  // Illegal instruction: count and skip; ECALL: back to M mode at s7.
  .align 2
handler:
  csrr s8, mcause
  li t5, 2
  beq s8, t5, 1f
  li t5, 0x1800
  csrs mstatus, t5
  csrw mepc, s7
  mret
1:
  addi s11, s11, 1
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  mret
