// One register-file error read by an integer-queue instruction and by a store (doc/units/
// safety.rst, "Register files" and "Precise hardware-error request"; requirements, use case 2):
// a corrupt integer register x (msafeinjx) read by `add t2, x, t1` (integer queue: the ADD's
// own exception) and D instructions later by `sd x, 0(a0)` (memory queue: the safety unit's
// request at the ROB head) gives exactly one precise hardware-error exception, mcause 19, with
// mepc in the interrupted program; D sweeps 0 to 23.
//
// Software cannot know which physical register an architectural register uses, so an attempt
// arms one physical register (candidates 1, 2, ... in turn, one per attempt) and writes twelve
// registers x (li), then, after 16 NOPs (so that the ADDs read the array, not a bypass), runs
// for each x: add t2, x, t1; D NOPs; sd x, 0(a0). When the armed register became one of the x,
// its ADD traps. The handler checks:
// - mepc is not the handler itself (a second exception before the handler's first instruction
//   retires): exit code 100 + D;
// - mcause 19 (code 41); mtval 0 (the ADD's own exception) with mepc inside the attempt code
//   of distance D, or the armed register (the store's request, taken before the oldest
//   instruction not yet retired: inside the attempt code, or after it once the store has
//   retired) (code 170 + D for another mtval, 150 + D for a nonzero mtval outside; a trap
//   with mtval 0 outside the attempt code is an integer-queue reader of a register that an
//   instruction after the disarm wrote while the injection was still armed: counted, and the
//   attempt repeats), and no hardware-error request left pending (msafestat[11], code
//   130 + D);
// then clears the records and goes on with the next distance. An attempt that ends without a
// trap disarms the injection and tries the next candidate; a distance that gets no trap within
// MAX_ATTEMPTS attempts fails with code 200 + D. While the injection is armed only the attempt
// code runs; the handler writes every register before it reads it. Spike has no model of the
// custom CSRs: the program is self-checking, runs with the Spike comparison off, and ends at
// once on Spike (marchid nonzero; this core reads 0).
#include "elm_test.h"

  .equ MSAFESTAT, 0x7c0
  .equ MSAFECLR,  0x7c1
  .equ MSAFECTL,  0x7c8
  .equ MSAFEINJX, 0x7c9

  .equ INJ_ARM_BIT5, 0x00050001    // BIT0 = 5, ARM
  .equ MAX_ATTEMPTS, 1000          // attempts per distance
  .equ NUM_CAND, 128               // physical register numbers tried (the largest file)
  .equ NUM_DIST, 24                // distances 0 to 23
  .equ ADD_T2_T1, 0x006003b3       // add t2, x0, t1 (rs1 field zero)
  .equ RS1_MASK, 0x000f8000

  // State in memory (the handler trusts no register of the interrupted program).
  .equ ST_DIST, 0                  // current distance
  .equ ST_CAND, 8                  // candidate physical register of the last attempt
  .equ ST_LEFT, 16                 // attempts left for this distance
  .equ ST_LO, 24                   // attempt code of this distance: first byte
  .equ ST_HI, 32                   // and its disarm (the attempt's last instruction)
  .equ ST_ADDS, 40                 // traps taken at an ADD (mtval 0), all distances
  .equ ST_REQS, 48                 // traps of the store's request (mtval REG)
  .equ ST_STRAY, 56                // integer-queue traps outside the attempt code

  // One attempt of distance d: entered with the injection armed, t1 = 1, a0 = &scratch.
  .macro ATTEMPT d
att_lo_\d:
  .irp x, s2, s3, s4, s5, s6, s7, s8, s9, s10, s11, a1, a2
  li \x, 0x5a
  .endr
  .rept 16
  nop
  .endr
  .irp x, s2, s3, s4, s5, s6, s7, s8, s9, s10, s11, a1, a2
  add t2, \x, t1
  .rept \d
  nop
  .endr
  sd \x, 0(a0)
  .endr
att_hi_\d:
  csrw MSAFEINJX, zero             // not fired, or fired into a register never read
  j next_attempt
  .endm

  TEST_BEGIN
  csrr t0, marchid
  bnez t0, on_reference_model
  csrw MSAFECTL, zero              // a stray fatal event must not halt the test
  li t0, 0x7ff                     // free every record and clear the flags
  csrw MSAFECLR, t0
  la t0, hw_handler
  csrw mtvec, t0
  la t3, state
  sd zero, ST_DIST(t3)
  sd zero, ST_ADDS(t3)
  sd zero, ST_REQS(t3)
  sd zero, ST_STRAY(t3)
  li t4, MAX_ATTEMPTS
  sd t4, ST_LEFT(t3)

  // ---- Next attempt: distance from memory, next candidate, arm, enter the attempt code ----
next_attempt:
  la t3, state
  ld t4, ST_LEFT(t3)
  ld s0, ST_DIST(t3)
  beqz t4, out_of_attempts
  addi t4, t4, -1
  sd t4, ST_LEFT(t3)
  ld s1, ST_CAND(t3)
  addi s1, s1, 1
  li t5, NUM_CAND
  bltu s1, t5, 1f
  li s1, 1
1:
  sd s1, ST_CAND(t3)
  slli t5, s0, 4                   // table entry: code start, code end
  la t4, att_table
  add t4, t4, t5
  ld t5, 0(t4)
  sd t5, ST_LO(t3)
  ld t4, 8(t4)
  sd t4, ST_HI(t3)
  la a0, scratch
  li t1, 1
  slli t0, s1, 8
  li t4, INJ_ARM_BIT5
  or t0, t0, t4
  csrw MSAFEINJX, t0
  jr t5

out_of_attempts:
  addi a0, s0, 200
  j elm_exit

  // ---- The attempt code, one copy per distance --------------------------------------------
  .align 2
  .option push
  .option norvc                    // 4-byte instructions: the handler reads the ADD at mepc
attempts:
  .irp d, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  ATTEMPT \d
  .endr
  .option pop

  // ---- Trap handler ---------------------------------------------------------------------------
  .align 2
hw_handler:
  csrr t0, mepc                    // a second exception is taken before this retires
  la t3, state
  ld s0, ST_DIST(t3)
  la t1, hw_handler
  beq t0, t1, second_trap
  csrr t1, mcause
  li t2, 19
  bne t1, t2, bad_cause
  ld t4, ST_LO(t3)
  ld t5, ST_HI(t3)
  bltu t0, t4, stray
  bltu t5, t0, stray               // the disarm at the end may be the head
  csrr t1, mtval
  beqz t1, at_add
  csrr t2, MSAFEINJX
  srli t2, t2, 8
  andi t2, t2, 0xff                // the armed physical register
  bne t1, t2, bad_tval
  ld t4, ST_REQS(t3)
  addi t4, t4, 1
  sd t4, ST_REQS(t3)
  j trap_ok
at_add:
  lwu t1, 0(t0)                    // an ADD's own exception: mepc is an add t2, x, t1
  li t2, ~RS1_MASK
  and t1, t1, t2
  li t2, ADD_T2_T1
  bne t1, t2, bad_tval
  ld t4, ST_ADDS(t3)
  addi t4, t4, 1
  sd t4, ST_ADDS(t3)
trap_ok:
  csrr t1, MSAFESTAT
  srli t1, t1, 11
  andi t1, t1, 1
  bnez t1, request_left
  li t0, 0x7ff                     // free the record for the next distance
  csrw MSAFECLR, t0
  csrw MSAFEINJX, zero
  addi s0, s0, 1
  sd s0, ST_DIST(t3)
  li t4, MAX_ATTEMPTS
  sd t4, ST_LEFT(t3)
  li t4, NUM_DIST
  beq s0, t4, all_done
  la t0, next_attempt
  csrw mepc, t0
  mret

all_done:
  ld t4, ST_ADDS(t3)               // at least one distance trapped at its ADD
  beqz t4, no_add_trap
  li t0, 1
  csrw MSAFECTL, t0
  TEST_PASS

  // Outside the attempt code: the store's request (mtval the armed register) is taken before
  // the oldest instruction not yet retired, which is past the attempt's last instruction when
  // the store retired first (an ADD that issued right behind its li read a bypass, not the
  // array, and has no exception of its own): it is this attempt's one exception. An
  // integer-queue reader (mtval 0) of a register written after the disarm by an instruction
  // that executed before it (the injection was still armed) is a trap of its own; the next
  // attempt rewrites that register. Anything else fails.
stray:
  csrr t1, mtval
  beqz t1, stray_add
  csrr t2, MSAFEINJX
  srli t2, t2, 8
  andi t2, t2, 0xff                // the armed physical register
  bne t1, t2, outside
  la t2, hw_handler                // ... never inside the handler (a second exception)
  bgeu t0, t2, outside
  la t2, next_attempt
  bltu t0, t2, outside
  ld t4, ST_REQS(t3)
  addi t4, t4, 1
  sd t4, ST_REQS(t3)
  j trap_ok
stray_add:
  ld t4, ST_STRAY(t3)
  addi t4, t4, 1
  sd t4, ST_STRAY(t3)
  li t0, 0x7ff
  csrw MSAFECLR, t0
  csrw MSAFEINJX, zero
  la t0, next_attempt
  csrw mepc, t0
  mret

second_trap:
  addi a0, s0, 100
  j elm_exit
request_left:
  addi a0, s0, 130
  j elm_exit
outside:
  addi a0, s0, 150
  j elm_exit
bad_tval:
  addi a0, s0, 170
  j elm_exit
bad_cause:
  TEST_FAIL 41
no_add_trap:
  TEST_FAIL 42

on_reference_model:
  TEST_PASS

  .section .rodata
  .align 3
att_table:
  .irp d, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20, 21, 22, 23
  .dword att_lo_\d, att_hi_\d
  .endr

  .data
  .align 3
state:
  .zero 64
scratch:
  .zero 8
