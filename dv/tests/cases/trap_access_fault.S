// Access-fault exceptions: load (cause 5), store/AMO (cause 7) and instruction fetch (cause 1)
// at addresses where no memory or device answers. The AXI model answers DECERR outside RAM
// and the HTIF page; Spike has no memory there. mtval is the faulting address; for the fetch
// fault mepc is the target too, and the handler returns through ra.
#include "elm_test.h"
  TEST_BEGIN
  .option push
  .option norvc
  SET_MTVEC handler
  li s11, 0
  li s0, 0x30000000
t1:
  ld s4, 0(s0)
  CHECK_TRAP 5, t1, 1
  bne s10, s0, 90f
t2:
  lw s4, 8(s0)
  CHECK_TRAP 5, t2, 2
  addi s1, s0, 8
  bne s10, s1, 90f
t3:
  sd s0, 16(s0)
  CHECK_TRAP 7, t3, 3
  addi s1, s0, 16
  bne s10, s1, 90f
  li s1, 0x100000000
t4:
  lbu s4, 0(s1)
  CHECK_TRAP 5, t4, 4
  bne s10, s1, 90f
  // Fetch from a fault address: the handler resumes at ra.
  jalr ra, 0(s0)
  CHECK s8, 1, 5
  bne s9, s0, 90f
  bne s10, s0, 90f
  CHECK s11, 5, 6
  .option pop
  TEST_PASS
90:
  TEST_FAIL 99

  .align 2
handler:
  csrr s8, mcause
  csrr s9, mepc
  csrr s10, mtval
  addi s11, s11, 1
  li t3, 1
  beq s8, t3, 1f
  addi t3, s9, 4
  csrw mepc, t3
  mret
1:
  csrw mepc, ra
  mret
