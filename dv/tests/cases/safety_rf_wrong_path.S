// A wrong-path reader of a corrupt register in a trap handler (doc/units/safety.rst, "Register
// files" and "Precise hardware-error request"; requirements, use case 2): one register-file error
// gives exactly one precise hardware-error exception, also when the trap handler then runs a
// register save on a mispredicted path.
//
// An attempt arms one physical register (msafeinjx; candidates 1, 2, ... in turn, the candidate
// kept in memory before the arm, as in safety_rf_store_dist; one that fired outside the set is
// armed again up to REARM_MAX times), writes two registers x (li), and after 16 NOPs (the reads
// then come from the array, not a bypass) runs `add t2, x, t1` for each: when the armed register
// became one of the x, its ADD (integer queue) takes its own exception, mcause 19, mtval 0, mepc
// that ADD. The handler, a copy of its own per variant (mtvec), checks that trap, then reaches
// through `jr` code that the branch predictor has never seen: `ld t5, 0(t5)`, `andi t5, t5, 0`,
// `beq t5, zero, skip`, always taken but predicted not taken (no BTB entry), and on the
// fall-through, the mispredicted path, `sd x, off(t6)` for every x: memory-queue readers of the
// corrupt register, whose request for the exception at the ROB head must follow them and be dropped
// by the mispredict. At skip the handler writes every x, notes the trap in memory, reads mepc (a
// CSR read issues at the ROB head, after the note has retired), resolves 16 branches on it as
// predicted (they reuse every branch tag, so a request kept with the mispredicted branch's tag
// would be shown there), adds 4 to mepc and returns; its correct path reads no x before writing it
// and makes no store before skip. Variant 0: the load's line (COLD_LINE, alone in its 4 KiB page,
// so no stream prefetch brings it) is not in the D-cache, so the branch resolves long after the
// stores read the register. Variant 1: the line (WARM_LINE) is read before every attempt, so the
// branch resolves a few cycles after the stores' reads. The set has two registers: with one address
// pipe (Management) a third store of the save can issue after that branch has resolved.
//
// The attempt ends with the disarm and a FENCE.I. An instruction after the disarm that runs before
// the disarm takes effect may take the injection (a register outside the set), and a memory-queue
// reader after the FENCE.I may read that register before the FENCE.I's flush; its request is then
// taken at the disarm or at the FENCE.I, with mtval the candidate (the reader or an older
// instruction, as the specification allows). The handler accepts exactly that request before the
// variant's trap (request_v), frees the record and resumes at mepc.
//
// Exit codes, v the variant: 20 + v a trap after the variant's trap was noted (at skip); 10 + v the
// handler entered, before that, with mepc in the handler code (a second exception inside it);
// 30 + v mcause not 19; 40 + v the exception's mepc not an `add t2, x, t1` of the attempt code;
// 50 + v mtval neither 0 nor the request above; 60 + v a hardware-error request pending
// (msafestat[11]) after the attempt; 70 + v a wrong-path store reached memory (a store area lost
// its pattern); 80 + v no trap within MAX_ATTEMPTS attempts; 90 + v the scenario did not take place
// (the register's record counts fewer than two reads: no wrong-path store read the register before
// the branch resolved). A failure in the handler prints the exit code, mepc, mcause and mtval of
// that trap, those of the variant's first trap and the candidate. Each variant prints the
// architectural register that trapped, the candidate, the attempts it took, the count of the
// register's record (its ADD's read and the wrong-path reads) and the requests taken at the disarm.
// Spike has no model of the custom CSRs: the program is self-checking, runs with the Spike
// comparison off, and ends at once on Spike (marchid nonzero; this core reads 0).
#include "elm_test.h"

#include "elm_safety_csr.h"

  .equ INJ_ARM_BIT5, 0x00050001    // BIT0 = 5, ARM
  .equ MAX_ATTEMPTS, 2000          // attempts per variant
  .equ NUM_CAND, 128               // physical register numbers tried (the largest file)
  .equ REARM_MAX, 8                // attempts more with a candidate that fired outside the set
  .equ NUM_VAR, 2                  // variants: load line not cached, cached
  .equ NUM_SET, 2                  // registers written and read by an attempt
  .equ SRC_INT_PRF, 8              // record source of the integer register file
  .equ ADD_T2_T1, 0x006003b3       // add t2, x0, t1 (rs1 field zero)
  .equ RS1_MASK, 0x000f8000
  .equ PATTERN, 0x5eedc0de5eedc0de // store area contents; no x ever holds it
  .equ COLD_LINE, 0x80200000       // variant 0's load line: nothing else in its page is touched
  .equ WARM_LINE, 0x80208000       // variant 1's load line: read before every attempt

  // State in memory (the handler trusts no register of the interrupted program).
  .equ ST_VAR, 0                   // current variant
  .equ ST_CAND, 8                  // candidate physical register of the attempt (before the arm)
  .equ ST_LEFT, 16                 // attempts left for this variant
  .equ ST_TRAPS, 24                // the variant's trap was handled (set at skip)
  .equ ST_RS1, 32                  // the trapping ADD's rs1
  .equ ST_RACES, 40                // requests at the disarm or FENCE.I (see request_v)
  .equ ST_REARM, 48                // attempts left with the same candidate

  // The registers of the set: written by the attempt, read by its ADDs and the wrong-path
  // register save; the handler reaches skip without reading any of them.
  .macro WRITE_SET val
  .irp x, s2, a1
  li \x, \val
  .endr
  .endm

  // Handler of variant v; `line` is the address of its load. Until skip it makes no store (no
  // wrong-path store waits for a store-queue entry) and keeps the trap registers in s8-s10 and
  // the ADD's rs1 in s11 (no attempt writes them; trap_fail prints them as the first trap's).
  .macro HANDLER v, line
  .align 6
hw_handler_\v:
  csrr t0, mepc                    // a second exception is taken before this retires
  la t3, state
  ld t4, ST_TRAPS(t3)
  bnez t4, second_trap_\v          // after the variant's trap was handled, any trap fails
  la t1, handlers_lo               // the handlers and all code after them
  bgeu t0, t1, in_handler_\v
  mv s8, t0
  csrr s9, mcause
  csrr s10, mtval
  li s11, 0
  li t4, 19
  bne s9, t4, bad_cause_\v
  bnez s10, request_\v
  la t1, attempt_lo                // mepc: an add t2, x, t1 of the attempt code
  bltu t0, t1, bad_epc_\v
  la t1, attempt_hi
  bgeu t0, t1, bad_epc_\v
  lwu t1, 0(t0)                    // (its line was read before the attempt: a D-cache hit)
  srli s11, t1, 15
  andi s11, s11, 31
  li t4, ~RS1_MASK
  and t1, t1, t4
  li t4, ADD_T2_T1
  bne t1, t4, bad_epc_\v
  li t5, \line
  la t6, wp_area + \v * 8 * NUM_SET
  la t4, wp_code_\v
  jr t4                            // no BTB entry: predicted to fall through
2:
  j 2b                             // the jump's fall-through, fetched until it resolves

  .align 6                         // the load, the branch and the stores in one I-cache line
wp_code_\v:
  ld t5, 0(t5)
  andi t5, t5, 0
  beq t5, zero, skip_\v            // always taken; predicted not taken (no BTB entry)
  sd s2, 0(t6)                     // the mispredicted path: a register save
  sd a1, 8(t6)
skip_\v:
  WRITE_SET 0
  la t3, state
  li t4, 1
  sd t4, ST_TRAPS(t3)
  sd s11, ST_RS1(t3)
  csrr t0, mepc                    // issues at the ROB head: the note above has retired
  .rept 16                         // branches resolved as predicted (not taken), which reuse
  beqz t0, 3f                      // every branch tag: a request kept with the mispredicted
  .endr                            // branch's tag would be shown here
  addi t0, t0, 4
  csrw mepc, t0
  mret
3:
  j 3b

  // A request of the safety unit (mtval nonzero) before the variant's trap. The one expected:
  // an instruction after the disarm that ran before the disarm took effect wrote the armed
  // register (outside the set), and a memory-queue reader after the FENCE.I read it before the
  // FENCE.I's flush squashed both; its trap is taken at the disarm or at the FENCE.I, with
  // mtval the candidate. No register of the set is corrupt (its ADD would have trapped first):
  // the attempt goes on at mepc; the record is freed.
request_\v:
  ld t4, ST_CAND(t3)
  bne s10, t4, bad_tval_\v
  la t1, attempt_disarm
  beq t0, t1, 4f
  la t1, attempt_hi
  bne t0, t1, bad_tval_\v
4:
  ld t4, ST_RACES(t3)
  addi t4, t4, 1
  sd t4, ST_RACES(t3)
  li t4, 0x7ff
  csrw MSAFECLR, t4
  mret

in_handler_\v:
  WRITE_SET 0
  li a0, 10 + \v
  j trap_fail
second_trap_\v:
  WRITE_SET 0
  li a0, 20 + \v
  j trap_fail
bad_cause_\v:
  WRITE_SET 0
  li a0, 30 + \v
  j trap_fail
bad_epc_\v:
  WRITE_SET 0
  li a0, 40 + \v
  j trap_fail
bad_tval_\v:
  WRITE_SET 0
  li a0, 50 + \v
  j trap_fail
  .endm

  .option push
  .option norvc                    // 4-byte instructions: the handler reads the ADD at mepc
  TEST_BEGIN
  csrr t0, marchid
  bnez t0, on_reference_model
  csrw MSAFECTL, zero              // a stray fatal event must not halt the test
  li t0, 0x7ff                     // free every record and clear the flags
  csrw MSAFECLR, t0
  la t0, wp_area
  li t1, PATTERN
  li t2, NUM_VAR * NUM_SET
1:
  sd t1, 0(t0)
  addi t0, t0, 8
  addi t2, t2, -1
  bnez t2, 1b
  la t3, state
  sd zero, ST_VAR(t3)

  // ---- A variant: its handler, a fresh attempt count --------------------------------------------
start_variant:
  la t3, state
  ld s0, ST_VAR(t3)
  slli t4, s0, 3
  la t5, handler_table
  add t5, t5, t4
  ld t5, 0(t5)
  csrw mtvec, t5
  li t4, MAX_ATTEMPTS
  sd t4, ST_LEFT(t3)
  sd zero, ST_TRAPS(t3)
  sd zero, ST_CAND(t3)
  sd zero, ST_RACES(t3)
  sd zero, ST_REARM(t3)
  li s8, 0                         // the handler's copy of the variant's trap registers
  li s9, 0
  li s10, 0

  // ---- Next attempt: next candidate, arm, enter the attempt code --------------------------------
next_attempt:
  la t3, state
  ld s0, ST_VAR(t3)
  ld t4, ST_TRAPS(t3)
  bnez t4, variant_done
  ld t4, ST_LEFT(t3)
  beqz t4, out_of_attempts
  addi t4, t4, -1
  sd t4, ST_LEFT(t3)
  ld s1, ST_CAND(t3)
  csrr t5, MSAFEINJX               // FIRED: an instruction outside the set took the injection
  andi t5, t5, 4                   // (the register is in use): arm it again, at most
  beqz t5, 2f                      // REARM_MAX times in a row
  ld t4, ST_REARM(t3)
  beqz t4, 2f
  addi t4, t4, -1
  sd t4, ST_REARM(t3)
  j 3f
2:
  li t4, REARM_MAX                 // the next candidate
  sd t4, ST_REARM(t3)
  addi s1, s1, 1
  li t5, NUM_CAND
  bltu s1, t5, 3f
  li s1, 1
3:
  sd s1, ST_CAND(t3)
  li t5, WARM_LINE                 // keep variant 1's load line in the D-cache
  ld t5, 0(t5)
  la t5, attempt_adds              // and the ADDs' line, which the handler reads
  lwu t5, 0(t5)
  li t0, 0x7ff                     // free the records of earlier attempts (reads of a
  csrw MSAFECLR, t0                // register outside the set that the FENCE.I squashed)
  li t1, 1
  slli t0, s1, 8
  li t4, INJ_ARM_BIT5
  or t0, t0, t4
  csrw MSAFEINJX, t0
  j attempt_lo

out_of_attempts:                   // the exit code, the variant and its disarm requests
  addi s6, s0, 80
  la a0, msg_fail
  call elm_puts
  mv a0, s6
  call elm_puthex
  la a0, msg_none
  call elm_puts
  mv a0, s0
  call elm_puthex
  la a0, msg_races
  call elm_puts
  la t3, state
  ld a0, ST_RACES(t3)
  call elm_puthex
  la a0, msg_end
  call elm_puts
  mv a0, s6
  j elm_exit

  // ---- The attempt code: entered with the injection armed and t1 = 1 ----------------------------
  .align 6                         // the ADDs in one D-cache line (next_attempt reads it)
attempt_lo:
  WRITE_SET 0x5a
  .rept 16
  nop
  .endr
attempt_adds:
  .irp x, s2, a1
  add t2, \x, t1
  .endr
attempt_disarm:
  csrw MSAFEINJX, zero             // not fired, or fired into a register never read
attempt_hi:
  fence.i                          // squash what executed before the disarm took effect
  j next_attempt

  // ---- After the trapped attempt: no request left, the store areas intact -----------------------
variant_done:
  csrr s6, MSAFESTAT               // read first; the checks follow the console line
  li s7, 0                         // a store area lost its pattern (either variant)
  la t0, wp_area
  li t1, PATTERN
  li t2, NUM_VAR * NUM_SET
1:
  ld t4, 0(t0)
  beq t4, t1, 2f
  li s7, 1
2:
  addi t0, t0, 8
  addi t2, t2, -1
  bnez t2, 1b
  jal ra, record_count             // s1: count of the candidate's record, 0 if none
  la a0, msg_var
  call elm_puts
  mv a0, s0
  call elm_puthex
  la a0, msg_rs1
  call elm_puts
  la t3, state
  ld a0, ST_RS1(t3)
  call elm_puthex
  la a0, msg_cand
  call elm_puts
  la t3, state
  ld a0, ST_CAND(t3)
  call elm_puthex
  la a0, msg_tries
  call elm_puts
  la t3, state
  ld t4, ST_LEFT(t3)
  li a0, MAX_ATTEMPTS
  sub a0, a0, t4
  call elm_puthex
  la a0, msg_count
  call elm_puts
  mv a0, s1
  call elm_puthex
  la a0, msg_races
  call elm_puts
  la t3, state
  ld a0, ST_RACES(t3)
  call elm_puthex
  la a0, msg_stat
  call elm_puts
  mv a0, s6
  call elm_puthex
  la a0, msg_end
  call elm_puts
  srli t1, s6, 11                  // no hardware-error request pending
  andi t1, t1, 1
  addi a0, s0, 60
  bnez t1, variant_fail
  addi a0, s0, 70                  // no wrong-path store reached memory
  bnez s7, variant_fail
  li t4, 2                         // the wrong-path stores read the register (the record
  addi a0, s0, 90                  // counts the ADD's read and at least one store's)
  bltu s1, t4, variant_fail
  li t0, 0x7ff                     // free the record for the next variant
  csrw MSAFECLR, t0
  csrw MSAFEINJX, zero
  la t3, state
  ld s0, ST_VAR(t3)
  addi s0, s0, 1
  sd s0, ST_VAR(t3)
  li t4, NUM_VAR
  bne s0, t4, start_variant
  li t0, 1
  csrw MSAFECTL, t0
  TEST_PASS
variant_fail:
  j elm_exit

  // The count of the valid record of source SRC_INT_PRF whose address is the candidate, in s1
  // (0 if there is none). Uses t0-t4.
record_count:
  la t3, state
  ld t3, ST_CAND(t3)
  li t2, 7
  li s1, 0
1:
  csrw MSAFESEL, t2
  csrr t0, MSAFEINFO
  andi t1, t0, 1
  beqz t1, 2f
  srli t1, t0, 8
  andi t1, t1, 0x1f
  li t4, SRC_INT_PRF
  bne t1, t4, 2f
  csrr t1, MSAFEADDR
  bne t1, t3, 2f
  srli s1, t0, 32
  li t4, 0xffff
  and s1, s1, t4
  ret
2:
  addi t2, t2, -1
  bgez t2, 1b
  ret

  // ---- Trap handlers, one copy per variant ------------------------------------------------------
handlers_lo:
  HANDLER 0, COLD_LINE
  HANDLER 1, WARM_LINE

  // A failed check in a handler (the set already written): the exit code, the trap registers,
  // the variant's first trap and the candidate on the console, then the exit.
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
  la a0, msg_first
  call elm_puts
  mv a0, s8
  call elm_puthex
  la a0, msg_mcause
  call elm_puts
  mv a0, s9
  call elm_puthex
  la a0, msg_mtval
  call elm_puts
  mv a0, s10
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
  .option pop

  .section .rodata
msg_var:
  .asciz "safety_rf_wrong_path: variant 0x"
msg_rs1:
  .asciz ", trap at the ADD of x 0x"
msg_cand:
  .asciz ", candidate 0x"
msg_tries:
  .asciz ", attempts 0x"
msg_count:
  .asciz ", record count 0x"
msg_races:
  .asciz ", requests at the disarm 0x"
msg_stat:
  .asciz ", msafestat 0x"
msg_none:
  .asciz ", no trap within MAX_ATTEMPTS attempts of variant 0x"
msg_end:
  .asciz "\n"
msg_fail:
  .asciz "safety_rf_wrong_path: exit code 0x"
msg_mepc:
  .asciz ", mepc 0x"
msg_mcause:
  .asciz ", mcause 0x"
msg_mtval:
  .asciz ", mtval 0x"
msg_first:
  .asciz "; first trap: mepc 0x"
  .align 3
handler_table:
  .dword hw_handler_0, hw_handler_1

  .data
  .align 6
state:
  .zero 64
wp_area:                           // the wrong-path stores' targets, NUM_SET words per variant
  .zero 8 * NUM_SET * NUM_VAR
