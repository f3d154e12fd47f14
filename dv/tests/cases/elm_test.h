// elm_test.h: assembler macros of the directed tests.
//
// A test is the function main, called by crt0 in machine mode. Check macros compare a register
// with a value computed from the ISA specification and end the test with the check's number as
// exit code on a mismatch; the register file and memory are compared against Spike as well.
// t6 (x31) is the macros' scratch register: tests keep data out of it.
#ifndef ELM_TEST_H
#define ELM_TEST_H

  .macro TEST_BEGIN
  .text
  .globl main
  .align 2
main:
  .endm

  // Pass: exit code 0.
  .macro TEST_PASS
  li a0, 0
  j elm_exit
  .endm

  // Fail with a code.
  .macro TEST_FAIL code
  li a0, \code
  j elm_exit
  .endm

  // reg must equal val (64-bit immediate).
  .macro CHECK reg, val, code
  li t6, \val
  beq \reg, t6, .Lck_ok\@
  li a0, \code
  j elm_exit
.Lck_ok\@:
  .endm

  // Run a register-register instruction on two immediate operands and check rd.
  .macro TEST_RR insn, a, b, res, code
  li s2, \a
  li s3, \b
  \insn s4, s2, s3
  CHECK s4, \res, \code
  .endm

  // Run a register-immediate instruction and check rd.
  .macro TEST_RI insn, a, imm, res, code
  li s2, \a
  \insn s4, s2, \imm
  CHECK s4, \res, \code
  .endm

  // Install a trap handler at label.
  .macro SET_MTVEC label
  la t0, \label
  csrw mtvec, t0
  .endm

#endif

// Trap handler that records mcause in s8, mepc in s9 and mtval in s10, counts traps in s11 and
// resumes after the trapping instruction (2 or 4 bytes, from its low bits). Only for traps
// whose mtval the privileged specification defines (address faults): illegal-instruction and
// breakpoint tests use TRAP_SKIP_NOTVAL, because mtval is implementation-defined there.
  .macro TRAP_SKIP_HANDLER name, read_tval
  .align 2
\name:
  csrr s8, mcause
  csrr s9, mepc
  .if \read_tval
  csrr s10, mtval
  .endif
  lhu t5, 0(s9)
  andi t5, t5, 3
  li t4, 3
  addi t3, s9, 2
  bne t5, t4, .Lskip2\@
  addi t3, s9, 4
.Lskip2\@:
  csrw mepc, t3
  addi s11, s11, 1
  mret
  .endm

// Check the last trap: cause, and the address of the trapping instruction at label.
  .macro CHECK_TRAP cause, label, code
  CHECK s8, \cause, \code
  la t4, \label
  bne s9, t4, .Lbad\@
  j .Lgood\@
.Lbad\@:
  TEST_FAIL \code
.Lgood\@:
  .endm
