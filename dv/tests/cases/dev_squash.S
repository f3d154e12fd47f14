// Squashed device loads and faulting loads make no bus access (architecture document, "Memory
// map": device space is accessed only at the ROB head, once, as a single beat with AxCACHE 0;
// LSU document: the D-cache lookup of a first-pass load that DC1 finds faulting or in device
// space is killed in DC2). Machine mode, unrolled blocks (every branch new to the predictor,
// so predicted not taken) of a load of a new line, an always-taken branch on its value and, on
// the fall-through path, a device load (the item's form: the same load is the branch target;
// also one only on the fall-through path) or a load of a locked PMP region (an access fault
// if it retired). The device load's address comes through 0 to 3 dependent adds so that the
// branch resolves with its copy in DC1 in some blocks. Then trap flushes: an ECALL or a
// faulting load at the head with a device load behind it whose address waits 0 to 7 adds.
// Checks (elm_tb_lsu_check, elm_tb_perf): every AXI read of device space is a single beat with
// AxCACHE 0 from the device port, their number equals the retired device loads
// (+dev_read_count), no AXI read of the PMP region (+forbid_read); +lsu_case names the
// counters of device and faulting loads killed in DC1 by a branch and by a flush, so the test
// fails when the race never happened. The device word holds a constant: every retired device
// load must return it (the co-simulation forces device load values from the core).
#include "elm_test.h"

#define DEV_WORD 0x40000f40    // device space: a word of the HTIF page, never written
#define PMP_LO 0x90000000      // locked PMP region without R/W/X: [PMP_LO, PMP_HI)
#define PMP_HI 0x90001000
#define LINES 0x81000000       // lines the program reads once each

  // One block: a new line, the branch on its value, the device load with D adds.
  .macro DEV_BLOCK d, only_ft
  ld t1, 0(a1)
  addi a1, a1, 64
  mv a4, s10
  .rept \d
  addi a4, a4, 0
  .endr
  beq t1, t1, 1f
  nop
  .if \only_ft
  ld a3, 0(a4)
  .endif
1:
  .if \only_ft == 0
  ld a2, 0(a4)
  add s5, s5, a2
  addi s6, s6, 1
  .endif
  .endm

  // A load of the PMP region on the fall-through path only.
  .macro FAULT_BLOCK d
  ld t1, 0(a1)
  addi a1, a1, 64
  mv a5, s9
  .rept \d
  addi a5, a5, 8
  .endr
  beq t1, t1, 1f
  ld a3, 0(a5)
1:
  .endm

  // A trap at the head (ECALL or a faulting load) with a device load behind it.
  .macro TRAP_BLOCK d, ecall
  mv a4, s10
  .if \ecall
  ecall
  .else
  ld a3, 0(s9)
  .endif
  .rept \d
  addi a4, a4, 0
  .endr
  ld a2, 0(a4)
  add s5, s5, a2
  addi s6, s6, 1
  .endm

  TEST_BEGIN
  .option push
  .option norvc
  la t0, dev_trap
  csrw mtvec, t0
  // Locked PMP region 1 (TOR from pmpaddr0) denies every access, M mode included.
  li t0, PMP_LO >> 2
  csrw pmpaddr0, t0
  li t0, PMP_HI >> 2
  csrw pmpaddr1, t0
  li t0, (0x88 << 8)
  csrw pmpcfg0, t0
  li s10, DEV_WORD
  li s9, PMP_LO
  li a1, LINES
  li s5, 0           // sum of the retired device loads
  li s6, 0           // their number
  li s7, 0           // traps taken
  li s4, 16          // rounds
2:
  .rept 4
  DEV_BLOCK 0, 0
  DEV_BLOCK 1, 0
  DEV_BLOCK 2, 0
  DEV_BLOCK 3, 0
  DEV_BLOCK 0, 1
  DEV_BLOCK 1, 1
  DEV_BLOCK 2, 1
  DEV_BLOCK 3, 1
  FAULT_BLOCK 0
  FAULT_BLOCK 1
  FAULT_BLOCK 2
  FAULT_BLOCK 3
  .endr
  .irp d, 0, 1, 2, 3, 4, 5, 6, 7
  TRAP_BLOCK \d, 1
  TRAP_BLOCK \d, 0
  .endr
  addi s4, s4, -1
  bnez s4, 2b
  .option pop
  // Every device load returned the word (0): sum 0; 16 x (16 + 16) device loads retired;
  // 16 x 16 traps.
  CHECK s5, 0, 1
  CHECK s6, 512, 2
  CHECK s7, 256, 3
  TEST_PASS

  // Skip the trapping instruction (4 bytes: ECALL or LD).
  .align 2
dev_trap:
  csrr t5, mepc
  addi t5, t5, 4
  csrw mepc, t5
  addi s7, s7, 1
  mret
