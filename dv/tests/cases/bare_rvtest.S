// bare_rvtest: a program in the style of the common bare-metal ISA test environment, with no
// part of the project's start-up code, library or symbols: its own entry and trap vector, the
// test number in gp, pass and fail through ECALL from M mode, and the exit loop
//   write_tohost: sw gp, tohost; j write_tohost
// which stores to tohost again and again (tohost and fromhost in cacheable RAM, bare_env.ld).
// The cases read and store values that the core and Spike may legitimately differ in, which
// the co-simulation must force or compare by the ISA's rules only: counter reads through
// Zicntr and Zihpm (rdcycle, rdinstret, hpmcounter3) and through the M-mode CSRs (mcycle,
// minstret), each stored to memory; medeleg written with all ones (bit 0 and bits 16 and up
// are implementation-defined); mepc written with bit 1 set; misa written with C clear
// (ignored by the core, C always on); marchid, mimpid and mvendorid. Self-checks are only what
// the ISA fixes: medeleg bit 11 (ECALL from M) reads zero, mepc bit 0 reads zero and bit 1 as
// written, minstret grows, a zero mcycle/minstret delta is impossible across a loop.
// Built without compressed instructions: Spike's reference run does clear misa.C.
#define TESTNUM gp
  .option norvc
  .section .text.init, "ax", @progbits
  .globl _start
_start:
  j reset_vector

  .align 2
trap_vector:
  // ECALL from M mode ends the test (gp: 1 pass, (n << 1) | 1 fail in case n); any other trap
  // is a failure of the current case.
  csrr t5, mcause
  li t6, 11
  beq t5, t6, write_tohost
  j fail

  .align 2
write_tohost:
  sw TESTNUM, tohost, t5
  j write_tohost

reset_vector:
  li x1, 0
  li x2, 0
  li x4, 0
  li x5, 0
  li x6, 0
  li x7, 0
  li x8, 0
  li x9, 0
  li x10, 0
  li x11, 0
  li x12, 0
  li x13, 0
  li x14, 0
  li x15, 0
  li x16, 0
  li x17, 0
  li x18, 0
  li x19, 0
  li x20, 0
  li x21, 0
  li x22, 0
  li x23, 0
  li x24, 0
  li x25, 0
  li x26, 0
  li x27, 0
  li x28, 0
  li x29, 0
  li x30, 0
  li x31, 0
  la t0, trap_vector
  csrw mtvec, t0
  csrwi medeleg, 0
  csrwi mideleg, 0
  csrwi mie, 0
  csrwi mcounteren, 7
  li TESTNUM, 0
  // Enter the tests through MRET with MPP = M, as the environment does.
  li t0, 3 << 11
  csrs mstatus, t0
  la t0, test_start
  csrw mepc, t0
  mret

  .text
test_start:
  la s0, results
  // Case 2: ALU and memory basics.
  li TESTNUM, 2
  li a0, 0x1234
  slli a0, a0, 20
  addi a0, a0, -7
  sd a0, 0(s0)
  ld a1, 0(s0)
  bne a0, a1, fail
  lw a2, 0(s0)
  sext.w a3, a0
  bne a2, a3, fail
  // Case 3: counter reads stored to memory (Zicntr, Zihpm and the M-mode counters).
  li TESTNUM, 3
  rdcycle t0
  sd t0, 8(s0)
  rdinstret t1
  sd t1, 16(s0)
  csrr t2, mcycle
  sd t2, 24(s0)
  csrr t3, minstret
  sd t3, 32(s0)
  csrr t4, hpmcounter3
  sd t4, 40(s0)
  li a0, 50
1:
  addi a0, a0, -1
  bnez a0, 1b
  csrr a1, minstret
  sd a1, 48(s0)
  csrr a2, mcycle
  sd a2, 56(s0)
  bleu a1, t3, fail
  beq a2, t2, fail
  // Case 4: medeleg with every bit written: ECALL from M (bit 11) is never delegable.
  li TESTNUM, 4
  li t0, -1
  csrw medeleg, t0
  csrr t1, medeleg
  sd t1, 64(s0)
  srli t2, t1, 11
  andi t2, t2, 1
  bnez t2, fail
  csrwi medeleg, 0
  // Case 5: mepc keeps bit 1 (IALIGN 16: C is on), bit 0 reads zero.
  li TESTNUM, 5
  la t0, test_start
  ori t0, t0, 3
  csrw mepc, t0
  csrr t1, mepc
  sd t1, 72(s0)
  andi t2, t1, 1
  bnez t2, fail
  andi t2, t1, 2
  beqz t2, fail
  // Case 6: misa written with C clear (the core ignores it; Spike's reference run clears C),
  // then set again; mepc read after it; the ID registers.
  li TESTNUM, 6
  csrr t0, misa
  sd t0, 80(s0)
  li t1, 1 << 2
  csrc misa, t1
  csrr t2, misa
  sd t2, 88(s0)
  csrs misa, t1
  csrr t3, mepc
  sd t3, 96(s0)
  csrr t4, marchid
  sd t4, 104(s0)
  csrr t5, mimpid
  sd t5, 112(s0)
  csrr t6, mvendorid
  sd t6, 120(s0)
  la t0, test_start
  csrw mepc, t0
  // Case 7: LR/SC on a doubleword of its own (no other agent: the SC must succeed on both).
  li TESTNUM, 7
  la a0, lrsc_word
  li a2, 5
2:
  lr.d a1, (a0)
  addi a1, a1, 3
  sc.d a3, a1, (a0)
  bnez a3, 2b
  addi a2, a2, -1
  bnez a2, 2b
  ld a1, 0(a0)
  li a4, 15 + 100
  bne a1, a4, fail
  // Case 8: a loop of stores that dirties several lines just before the exit.
  li TESTNUM, 8
  la a0, fill
  li a1, 64
3:
  sd a1, 0(a0)
  addi a0, a0, 8
  addi a1, a1, -1
  bnez a1, 3b

pass:
  fence
  li TESTNUM, 1
  li a7, 93
  li a0, 0
  ecall

fail:
  fence
4:
  beqz TESTNUM, 4b
  sll TESTNUM, TESTNUM, 1
  or TESTNUM, TESTNUM, 1
  li a7, 93
  mv a0, TESTNUM
  ecall

  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0

  .data
  .align 6
lrsc_word:
  .dword 100
  .align 6
results:
  .zero 128
fill:
  .zero 512
