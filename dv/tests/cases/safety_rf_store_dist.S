// One register-file error read by an integer-queue instruction and by a store (doc/units/
// safety.rst, "Register files" and "Precise hardware-error request"; requirements, use case 2):
// a corrupt integer register x (msafeinjx) read by `add t2, x, t1` (integer queue: the ADD's
// own exception) and D instructions later by `sd x, 0(a0)` (memory queue: the safety unit's
// request at the ROB head) gives exactly one precise hardware-error exception, mcause 19, with
// mepc in the interrupted program and mtval 0 or the corrupted register; D sweeps 0 to 23.
//
// Software cannot know which physical register an architectural register uses, so an attempt
// arms one physical register (candidates 1, 2, ... in turn, one per attempt; the candidate is
// kept in memory before the arm) and writes twelve registers x (li), then, after 16 NOPs (so
// that the ADDs read the array, not a bypass), runs for each x: add t2, x, t1; D NOPs;
// sd x, 0(a0). When the armed register became one of the x, its ADD traps. The attempt ends
// with the disarm and a FENCE.I: instructions after the disarm may execute before it and write
// a register while the injection is still armed; the FENCE.I's flush squashes them, so every
// instruction that retires after the attempt was fetched after the disarm, and the one
// register the injection can have corrupted is the attempt's candidate. The handler checks:
// - mepc is not the handler itself (a second exception before the handler's first instruction
//   retires): exit code 100 + D;
// - mcause 19 (code 41); mepc inside the attempt code of distance D, its disarm and FENCE.I
//   included (code 150 + D); mtval 0 with mepc an `add t2, x, t1` (the ADD's own exception),
//   or mtval the attempt's candidate (the store's request, taken before the oldest
//   instruction not yet retired) (code 170 + D otherwise); and no hardware-error request left
//   pending (msafestat[11], code 130 + D);
// then clears the records and goes on with the next distance. An attempt that ends without a
// trap disarms the injection and tries the next candidate; a distance that gets no trap within
// MAX_ATTEMPTS attempts fails with code 200 + D. While the injection is armed only the attempt
// code runs; the handler writes every register before it reads it, the attempt's first, before
// its first branch. A failed check prints the exit code, mepc, mcause, mtval and the candidate
// on the console. At the end the console shows how many distances trapped at the ADD and how
// many by the store's request. Spike has no model of the custom CSRs: the program is
// self-checking, runs with the Spike comparison off, and ends at once on Spike (marchid
// nonzero; this core reads 0).
#include "elm_test.h"

#include "elm_safety_csr.h"

  .equ INJ_ARM_BIT5, 0x00050001    // BIT0 = 5, ARM
  .equ MAX_ATTEMPTS, 1000          // attempts per distance
  .equ NUM_CAND, 128               // physical register numbers tried (the largest file)
  .equ NUM_DIST, 24                // distances 0 to 23
  .equ ADD_T2_T1, 0x006003b3       // add t2, x0, t1 (rs1 field zero)
  .equ RS1_MASK, 0x000f8000

  // State in memory (the handler trusts no register of the interrupted program).
  .equ ST_DIST, 0                  // current distance
  .equ ST_CAND, 8                  // candidate physical register of the attempt (before the arm)
  .equ ST_LEFT, 16                 // attempts left for this distance
  .equ ST_LO, 24                   // attempt code of this distance: first byte
  .equ ST_HI, 32                   // and its FENCE.I (the attempt's last instruction)
  .equ ST_ADDS, 40                 // traps taken at an ADD (mtval 0), all distances
  .equ ST_REQS, 48                 // traps of the store's request (mtval the candidate)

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
  csrw MSAFEINJX, zero             // not fired, or fired into a register never read
att_hi_\d:
  fence.i                          // squash what executed before the disarm took effect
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
  // The corrupt register is still one of the attempt's (it traps at every read until it is
  // written): write them all before any branch, so that no instruction on a mispredicted path
  // of the handler reads it (a wrong-path reader of a corrupt register in the handler is
  // safety_rf_wrong_path's case).
  .irp x, s2, s3, s4, s5, s6, s7, s8, s9, s10, s11, a1, a2, t2
  li \x, 0
  .endr
  la t3, state
  ld s0, ST_DIST(t3)
  la t1, hw_handler
  beq t0, t1, second_trap
  csrr t1, mcause
  li t2, 19
  bne t1, t2, bad_cause
  ld t4, ST_LO(t3)
  ld t5, ST_HI(t3)
  bltu t0, t4, outside
  bltu t5, t0, outside             // the disarm or the FENCE.I at the end may be the head
  csrr t1, mtval
  beqz t1, at_add
  ld t2, ST_CAND(t3)               // the attempt's armed physical register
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
  la a0, msg_adds                  // how the 24 distances trapped, on the console
  call elm_puts
  la t3, state
  ld a0, ST_ADDS(t3)
  call elm_puthex
  la a0, msg_reqs
  call elm_puts
  la t3, state
  ld a0, ST_REQS(t3)
  call elm_puthex
  la a0, msg_end
  call elm_puts
  la t3, state
  ld t4, ST_ADDS(t3)               // at least one distance trapped at its ADD
  beqz t4, no_add_trap
  li t0, 1
  csrw MSAFECTL, t0
  TEST_PASS

second_trap:
  addi a0, s0, 100
  j trap_fail
request_left:
  addi a0, s0, 130
  j trap_fail
outside:
  addi a0, s0, 150
  j trap_fail
bad_tval:
  addi a0, s0, 170
  j trap_fail
bad_cause:
  li a0, 41
  j trap_fail
no_add_trap:
  TEST_FAIL 42

  // A failed check in the handler: the exit code, the trap registers and the attempt's
  // candidate on the console, then the exit.
trap_fail:
  mv s6, a0
  la a0, msg_fail
  call elm_puts
  mv a0, s6
  call elm_puthex
  la a0, msg_mepc
  call elm_puts
  csrr a0, mepc
  call elm_puthex
  la a0, msg_mcause
  call elm_puts
  csrr a0, mcause
  call elm_puthex
  la a0, msg_mtval
  call elm_puts
  csrr a0, mtval
  call elm_puthex
  la a0, msg_cand
  call elm_puts
  la t3, state
  ld a0, ST_CAND(t3)
  call elm_puthex
  la a0, msg_end
  call elm_puts
  mv a0, s6
  j elm_exit

on_reference_model:
  TEST_PASS

  .section .rodata
msg_adds:
  .asciz "safety_rf_store_dist: traps at the ADD 0x"
msg_reqs:
  .asciz ", traps of the store's request 0x"
msg_end:
  .asciz "\n"
msg_fail:
  .asciz "safety_rf_store_dist: exit code 0x"
msg_mepc:
  .asciz ", mepc 0x"
msg_mcause:
  .asciz ", mcause 0x"
msg_mtval:
  .asciz ", mtval 0x"
msg_cand:
  .asciz ", candidate 0x"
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
