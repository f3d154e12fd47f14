// I-cache parity errors injected through msafeinj, register-only (no store anywhere): a
// single-bit error injected into the I-cache data array and then into its tag array is found
// by the parity check on the next lookup, recovered by refetch (the code that was refetched
// computes the value the ISA specification gives) and logged as a corrected record of the right
// source (1 data, 0 tag) with the specified syndrome (bit 0 for a data error in 32-bit word 0,
// bit 4 for a tag error), a count of at least one and a line address inside the program
// (doc/units/safety.rst, doc/registers.rst).
//
// Each injection is armed, followed by FENCE.I (every line invalid) and a call into code that
// therefore misses: the first word the refill writes is the corrupted one. A refill started by
// speculative fetch between the CSR write and FENCE.I can take the injection into a line that
// FENCE.I then discards; the attempt is repeated (at most eight times) until a record appears,
// and every attempt must have fired. Spike has no model of the safety CSRs: the program is
// self-checking, runs with the Spike comparison off, and ends at once on Spike (marchid
// nonzero; this core reads 0).
#include "elm_test.h"

#include "elm_safety_csr.h"

  .equ WORK_RESULT, 0x1ff2a0         // work(): sum of 3 * i + 7 * a for i < 64, a = 0x1234

  TEST_BEGIN
  csrr t0, marchid
  bnez t0, on_reference_model
  csrr s4, MSAFESTAT
  CHECK s4, 0, 1
  csrw MSAFECTL, zero              // a stray fatal event must not halt the test

  // ---- Data array: bit 5 of the stored word (data word 0, parity group 0) ----------------
  li s6, 0x00050101                // BIT0 = 5, array 1, ARM
  li s7, 1                         // expected source
  jal ra, inject_until_recorded
  // s3 = record index, s4 = msafeinfo, s5 = msafeaddr
  andi t0, s4, 0xc
  CHECK t0, 0x4, 20                // severity corrected
  srli t0, s4, 16
  andi t0, t0, 0xff
  CHECK t0, 0x01, 21               // syndrome: data word 0
  srli t0, s4, 32
  beqz t0, 80f                     // count at least one
  jal ra, check_line_addr
  // Free the record: its valid bit and its view go.
  li t0, 1
  sll t0, t0, s3
  csrw MSAFECLR, t0
  csrr t1, MSAFESTAT
  and t1, t1, t0
  CHECK t1, 0, 22
  csrw MSAFESEL, s3
  csrr t1, MSAFEINFO
  CHECK t1, 0, 23
  csrr t1, MSAFEADDR
  CHECK t1, 0, 24

  // ---- Tag array: bit 3 of the tag word ------------------------------------------------------
  li s6, 0x00030001                // BIT0 = 3, array 0, ARM
  li s7, 0
  jal ra, inject_until_recorded
  andi t0, s4, 0xc
  CHECK t0, 0x4, 30
  srli t0, s4, 16
  andi t0, t0, 0x10
  CHECK t0, 0x10, 31               // syndrome bit 4: tag
  srli t0, s4, 32
  beqz t0, 80f
  jal ra, check_line_addr

  // ---- No other flag; every record is a corrected I-cache one -----------------------------
  csrr t0, MSAFESTAT
  li t1, 0x3ef00                   // overflow, dropped, watchdog, hardware error, uncorrected,
  and t0, t0, t1                   // fatal, safe-state request and grant, fatal latched
  CHECK t0, 0, 40
  li s3, 7
2:
  csrw MSAFESEL, s3
  csrr t0, MSAFEINFO
  andi t1, t0, 1
  beqz t1, 3f
  andi t1, t0, 0xc
  li t2, 0x4
  bne t1, t2, 81f
  srli t1, t0, 8
  andi t1, t1, 0x1f
  li t2, 1
  bgtu t1, t2, 81f
3:
  addi s3, s3, -1
  bgez s3, 2b
  li t0, 0xff
  csrw MSAFECLR, t0
  csrr t0, MSAFESTAT
  andi t0, t0, 0xff
  CHECK t0, 0, 41
  li t0, 1
  csrw MSAFECTL, t0
  TEST_PASS
on_reference_model:
  TEST_PASS
80:
  TEST_FAIL 50
81:
  TEST_FAIL 51

  // Arm msafeinj = s6, invalidate the I-cache and run work() until a record of source s7
  // exists (at most eight attempts). Returns its index in s3, msafeinfo in s4 and msafeaddr in
  // s5. Uses s2, s8-s11, t0-t2; the return address is kept in s11.
inject_until_recorded:
  mv s11, ra
  li s2, 8
4:
  csrw MSAFEINJ, s6
  fence.i
  li a0, 0x1234
  jal ra, work
  CHECK a0, WORK_RESULT, 10
  csrr t0, MSAFEINJ
  andi t0, t0, 0x5
  CHECK t0, 0x4, 11                // FIRED, no longer ARMed
  csrr t0, MSAFESTAT
  andi s8, t0, 0xff
  li s3, 0
5:
  srl t0, s8, s3
  andi t0, t0, 1
  beqz t0, 6f
  csrw MSAFESEL, s3
  csrr s4, MSAFEINFO
  srli t0, s4, 8
  andi t0, t0, 0x1f
  bne t0, s7, 6f
  csrr s5, MSAFEADDR
  mv ra, s11
  ret
6:
  addi s3, s3, 1
  li t0, 8
  bltu s3, t0, 5b
  addi s2, s2, -1
  bnez s2, 4b
  TEST_FAIL 12

  // The record's address (s5) is a 64-byte line inside the program.
check_line_addr:
  andi t0, s5, 63
  CHECK t0, 0, 60
  la t0, _start
  andi t0, t0, -64
  bltu s5, t0, 7f
  la t0, __bss_start
  bgeu s5, t0, 7f
  ret
7:
  TEST_FAIL 61

  // Register-only work in lines of its own, fetched again after every FENCE.I:
  // a0 = sum over i < 64 of (3 * i + 7 * a0).
  .align 6
work:
  li t0, 0
  li t1, 0
  li t2, 64
  li a1, 7
  mul a1, a1, a0
8:
  slli a2, t0, 1
  add a2, a2, t0
  add a2, a2, a1
  add t1, t1, a2
  addi t0, t0, 1
  bltu t0, t2, 8b
  mv a0, t1
  ret
