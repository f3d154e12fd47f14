// Register-file parity (doc/units/safety.rst, "Register files"; doc/registers.rst): a one-shot
// injection through msafeinjx (integer file) and then msafeinjf (FP file) corrupts one bit of
// a chosen physical register on its next write; the next read of it raises the precise
// hardware-error exception (mcause 19), a record of source 8 (integer) or 9 (FP) with the
// physical register as its address and severity uncorrected, and fault_uncorrected_o
// (msafestat[13]; the safety-manager model acknowledges late with +safety_ack_delay, so the
// program can read the output before its acknowledge).
//
// Software cannot know which physical register an architectural register maps to, so each
// part arms one physical register after the other (1, 2, ... for the integer file, 0, 1, ...
// for the FP file) and runs a loop that writes and reads registers until a trap comes: an
// attempt whose register was not written is disarmed and the next register is armed; an
// attempt that fired without a trap (the corrupted word went to a wrong-path instruction and
// was overwritten) arms the same register again. The trap handler takes the armed register
// from the REG field of the injection register (not from a general register, which may be the
// corrupted one), first overwrites every register the attempts write, and checks:
// - integer: mcause 19, mepc inside the attempt code, mtval 0 (an integer-queue micro-op
//   traps itself), FIRED set and ARM clear, a record {source 8, severity 2, address REG,
//   count >= 1}, msafestat[13] set, no hardware-error request pending;
// - FP: mcause 19, mepc inside the attempt code, mtval = REG (an FPU reader gets the trap at
//   the ROB head from the safety unit, whose tval is the record's address), FIRED set, a
//   record {source 9, severity 2, address REG}, msafestat[13] set, no request pending.
// Spike has no model of these registers: the program is self-checking, runs with the Spike
// comparison off, and ends at once on Spike (marchid nonzero; this core reads 0).
#include "elm_test.h"

#include "elm_safety_csr.h"

  .equ INJ_ARM_BIT5, 0x00050001    // BIT0 = 5, ARM
  .equ MAX_ATTEMPTS, 600           // attempts per part, over all registers
  .equ NUM_CAND, 128               // physical register numbers tried (the largest file)

  TEST_BEGIN
  csrr t0, marchid
  bnez t0, on_reference_model
  csrw MSAFECTL, zero              // a stray fatal event must not halt the test
  li t0, 0x7ff                     // free every record and clear the flags
  csrw MSAFECLR, t0
  csrr t0, MSAFESTAT
  andi t0, t0, 0xff
  CHECK t0, 0, 1
  la t0, int_handler
  csrw mtvec, t0

  // ---- Integer file --------------------------------------------------------------------------
  li s0, 1                         // candidate physical register
  li s2, MAX_ATTEMPTS
int_region:
int_try:
  slli t0, s0, 8
  li t1, INJ_ARM_BIT5
  or t0, t0, t1
  csrw MSAFEINJX, t0
  li a0, 1
  li a1, 2
  li a2, 3
  li a3, 4
  li a4, 5
  li a5, 6
  li s1, 48
1:
  add a0, a0, a1
  add a1, a1, a2
  xor a2, a2, a0
  addi a3, a2, 7
  add a4, a3, a0
  sub a5, a4, a1
  add a0, a0, a5
  addi s1, s1, -1
  bnez s1, 1b
  csrr t0, MSAFEINJX
  andi t1, t0, 4
  bnez t1, 2f                      // fired without a trap: arm the same register again
  csrw MSAFEINJX, zero
  addi s0, s0, 1
  li t2, NUM_CAND
  bltu s0, t2, 2f
  li s0, 1
2:
  addi s2, s2, -1
  bnez s2, int_try
int_region_end:
  TEST_FAIL 2                      // no injection reached a read

  .align 2
int_handler:
  li t0, 0
  li t1, 0
  li t2, 0
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li s0, 0
  li s1, 0
  li s2, 0
  csrr t0, mcause
  CHECK t0, 19, 10
  csrr t0, mepc
  la t1, int_region
  bltu t0, t1, 90f
  la t1, int_region_end
  bgeu t0, t1, 90f
  csrr t0, mtval
  CHECK t0, 0, 11
  csrr s3, MSAFEINJX
  andi t0, s3, 7
  CHECK t0, 4, 12                  // FIRED, ARM clear
  srli s3, s3, 8
  andi s3, s3, 0xff                // the corrupted physical register
  li s4, 8                         // expected source
  jal ra, find_record
  csrr t0, MSAFESTAT
  srli t1, t0, 13
  andi t1, t1, 1
  CHECK t1, 1, 13                  // fault_uncorrected_o
  srli t1, t0, 11
  andi t1, t1, 1
  CHECK t1, 0, 14                  // no hardware-error request left
  srli t1, t0, 14
  andi t1, t1, 1
  CHECK t1, 0, 15                  // no fatal fault
  la t0, fp_part
  csrw mepc, t0
  mret

  // ---- FP file -------------------------------------------------------------------------------
fp_part:
  // Wait for the acknowledge of the first fault, so that the FP part shows its own output.
  li t2, 200000
3:
  csrr t0, MSAFESTAT
  srli t0, t0, 13
  andi t0, t0, 1
  beqz t0, 4f
  addi t2, t2, -1
  bnez t2, 3b
  TEST_FAIL 3
4:
  li t0, 0xff
  csrw MSAFECLR, t0
  la t0, fp_handler
  csrw mtvec, t0
  li t0, 0x2000                    // mstatus.FS = Initial
  csrs mstatus, t0
  li s0, 0
  li s2, MAX_ATTEMPTS
fp_region:
fp_try:
  slli t0, s0, 8
  li t1, INJ_ARM_BIT5
  or t0, t0, t1
  csrw MSAFEINJF, t0
  li a0, 3
  fcvt.d.l fa0, a0
  fcvt.d.l fa1, a0
  fcvt.d.l fa2, a0
  fcvt.d.l fa3, a0
  li s1, 48
5:
  fadd.d fa0, fa0, fa1
  fadd.d fa1, fa1, fa2
  fsub.d fa2, fa2, fa0
  fadd.d fa3, fa2, fa1
  fsgnj.d fa1, fa3, fa0
  addi s1, s1, -1
  bnez s1, 5b
  csrr t0, MSAFEINJF
  andi t1, t0, 4
  bnez t1, 6f
  csrw MSAFEINJF, zero
  addi s0, s0, 1
  li t2, NUM_CAND
  bltu s0, t2, 6f
  li s0, 0
6:
  addi s2, s2, -1
  bnez s2, fp_try
fp_region_end:
  TEST_FAIL 4

  .align 2
fp_handler:
  li t0, 0
  li t1, 0
  li t2, 0
  li a0, 0
  li s0, 0
  li s1, 0
  li s2, 0
  csrr t0, mcause
  CHECK t0, 19, 20
  csrr t0, mepc
  la t1, fp_region
  bltu t0, t1, 91f
  la t1, fp_region_end
  bgeu t0, t1, 91f
  csrr s3, MSAFEINJF
  andi t0, s3, 7
  CHECK t0, 4, 21                  // FIRED, ARM clear
  srli s3, s3, 8
  andi s3, s3, 0xff
  csrr t0, mtval
  bne t0, s3, 92f                  // tval: the physical register
  li s4, 9
  jal ra, find_record
  csrr t0, MSAFESTAT
  srli t1, t0, 13
  andi t1, t1, 1
  CHECK t1, 1, 22
  srli t1, t0, 11
  andi t1, t1, 1
  CHECK t1, 0, 23
  li t0, 1
  csrw MSAFECTL, t0
  TEST_PASS

on_reference_model:
  TEST_PASS
90:
  TEST_FAIL 16                     // integer trap outside the attempt code
91:
  TEST_FAIL 24                     // FP trap outside the attempt code
92:
  TEST_FAIL 25                     // FP trap with another mtval

  // A valid record of source s4, severity uncorrected, address s3 and a count of at least one
  // must exist. Uses t0-t2 and s5.
find_record:
  li s5, 7
7:
  csrw MSAFESEL, s5
  csrr t0, MSAFEINFO
  andi t1, t0, 1
  beqz t1, 8f
  srli t1, t0, 8
  andi t1, t1, 0x1f
  bne t1, s4, 8f
  csrr t1, MSAFEADDR
  bne t1, s3, 8f
  andi t1, t0, 0xc
  li t2, 0x8
  bne t1, t2, 93f                  // severity uncorrected
  srli t1, t0, 32
  beqz t1, 93f                     // count at least one
  ret
8:
  addi s5, s5, -1
  bgez s5, 7b
  TEST_FAIL 30                     // no record of the register
93:
  TEST_FAIL 31
