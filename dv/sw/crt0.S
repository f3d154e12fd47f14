// crt0: start-up code of the test programs (machine mode, bare metal).
//
// Writes every integer register before any read, so that the core (random initial state) and
// Spike (whose boot ROM leaves values in a0, a1 and t0) agree; installs the default trap
// handler; sets gp and sp; clears .bss; calls main and passes its return value to elm_exit.
// The FPU stays off (mstatus.FS = Off): a program that uses it calls elm_fp_enable first.
// A trap taken by a program that did not install its own handler ends the test with exit
// code 0x400 + mcause (interrupts: 0x800 + cause).
  .section .text.init, "ax", @progbits
  .globl _start
_start:
  .option push
  .option norvc
  li x1, 0
  li x2, 0
  li x3, 0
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
  .option pop
  la t0, elm_default_trap
  csrw mtvec, t0
  .option push
  .option norelax
  la gp, __global_pointer$
  .option pop
  la sp, _stack_top
  la t0, __bss_start
  la t1, __bss_end
1:
  bgeu t0, t1, 2f
  sd zero, 0(t0)
  addi t0, t0, 8
  j 1b
2:
  li a0, 0
  li a1, 0
  call main
  tail elm_exit

// Default trap handler: any trap here is a test failure.
  .align 2
  .globl elm_default_trap
elm_default_trap:
  csrr a0, mcause
  bltz a0, 1f
  andi a0, a0, 0x3ff
  addi a0, a0, 0x400
  tail elm_exit
1:
  andi a0, a0, 0x3ff
  addi a0, a0, 0x7ff
  addi a0, a0, 1
  tail elm_exit

// elm_fp_enable: mstatus.FS = Initial, fcsr = 0, every FP register written with +0.0.
  .text
  .align 2
  .globl elm_fp_enable
elm_fp_enable:
  li t0, 0x2000
  csrs mstatus, t0
  csrwi fcsr, 0
  .irp r, 0,1,2,3,4,5,6,7,8,9,10,11,12,13,14,15,16,17,18,19,20,21,22,23,24,25,26,27,28,29,30,31
  fmv.d.x f\r, zero
  .endr
  ret

// elm_exit(code): end the test through HTIF; code 0 is a pass. Does not return.
  .text
  .align 2
  .globl elm_exit
elm_exit:
  mv t2, a0
  call elm_htif_wait
  slli t2, t2, 1
  ori t2, t2, 1
  la t0, tohost
  sd t2, 0(t0)
1:
  j 1b

// elm_htif_wait: wait until the host has consumed the previous command (tohost reads zero).
// The two instructions from htif_wait_begin up to htif_wait_end poll a value whose timing
// differs between Spike and the testbench; the commit scoreboard skips them on both sides.
  .align 2
  .globl elm_htif_wait
  .globl htif_wait_begin
  .globl htif_wait_end
elm_htif_wait:
  la t1, tohost
htif_wait_begin:
  ld t0, 0(t1)
  bnez t0, htif_wait_begin
htif_wait_end:
  ret

// elm_mark(slot): write mcycle and minstret to report slot 0..15 (elm_report + 16 * slot, in
// the HTIF page). The testbench notes the retire cycle of these stores and prints the slots;
// the counter values differ between Spike and the core, so the commit scoreboard skips the
// instructions from mark_begin up to mark_end on both sides, and the code clears every
// register it wrote before leaving.
  .text
  .align 2
  .globl elm_mark
  .globl mark_begin
  .globl mark_end
elm_mark:
mark_begin:
  csrr t0, mcycle
  csrr t1, minstret
  la t2, elm_report
  andi a0, a0, 15
  slli a0, a0, 4
  add t2, t2, a0
  sd t0, 0(t2)
  sd t1, 8(t2)
  li t0, 0
  li t1, 0
  li t2, 0
  li a0, 0
mark_end:
  ret

// HTIF words (Spike's host-target interface).
  .section .tohost, "aw", @progbits
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
  .align 8
  .globl elm_report
elm_report:
  .space 256
