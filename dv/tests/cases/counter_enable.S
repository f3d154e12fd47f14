// Counter-enable traps (privileged specification, "Machine Counter-Enable Register" and
// "Supervisor Counter-Enable Register"): a read of cycle, time, instret or hpmcounter3 from S
// mode is an illegal instruction (cause 2) unless its bit in mcounteren is set; from U mode it
// also needs its bit in scounteren. Each pattern below enters S or U mode, reads the four
// counters and returns by ECALL; the handler counts the illegal-instruction traps and skips
// the read. Spike gives the expected trace; it needs Zicntr and Zihpm in its ISA string
// (counter values are not compared, only which reads trap).
#include "elm_test.h"

  // Run the reads in mode mpp (MPP bits) with the given enables; expect ntraps traps.
  .macro PATTERN mpp, mcen, scen, ntraps, code
  li t0, \mcen
  csrw mcounteren, t0
  li t0, \scen
  csrw scounteren, t0
  li s11, 0
  la s7, .Lback\@
  li a0, \mpp
  la a1, reads
  j enter
.Lback\@:
  CHECK s11, \ntraps, \code
  .endm

  TEST_BEGIN
  SET_MTVEC handler
  li t0, -1
  csrw pmpaddr0, t0
  li t0, 0x1f
  csrw pmpcfg0, t0
  // S mode: only mcounteren matters.
  PATTERN 0x0800, 0x0, 0x0, 4, 1
  PATTERN 0x0800, 0xf, 0x0, 0, 2
  PATTERN 0x0800, 0x1, 0xf, 3, 3
  PATTERN 0x0800, 0xa, 0x0, 2, 4
  // U mode: both registers.
  PATTERN 0x0000, 0xf, 0x0, 4, 5
  PATTERN 0x0000, 0x0, 0xf, 4, 6
  PATTERN 0x0000, 0xf, 0xf, 0, 7
  PATTERN 0x0000, 0xf, 0x5, 2, 8
  PATTERN 0x0000, 0x9, 0xc, 3, 9
  TEST_PASS

enter:
  li t0, 0x1800
  csrc mstatus, t0
  csrs mstatus, a0
  csrw mepc, a1
  mret

reads:
  rdcycle a2
  rdtime a3
  rdinstret a4
  csrr a5, hpmcounter3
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
