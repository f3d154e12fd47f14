// safety_hwerr_head.h: body of the safety_hwerr_head_*.S tests (assembler; each test defines
// HWERR_MODE and HWERR_TIMEOUT, then includes this file).
//
// A register-file parity error detected while the ROB head is a load whose AXI read the
// testbench delays or drops (doc/units/safety.rst, "Register files", "Precise hardware-error
// request" and "The 16-cycle bound per path"; doc/units/commit.rst, "Interrupts"):
//   HWERR_MODE 0  the head is a device load whose read is dropped; msafebto = HWERR_TIMEOUT
//                 answers it with SLVERR: the load's access fault (mcause 5, mtval the device
//                 address) and then one hardware-error exception;
//   HWERR_MODE 1  the head is a device load answered late (+axi_late, below HWERR_TIMEOUT):
//                 the load completes with its data and retires, then one hardware-error
//                 exception;
//   HWERR_MODE 2  the head is a cacheable load waiting for its refill (answered late): the
//                 head is interruptible, so the hardware-error exception comes before the load
//                 (mepc the load), which executes again after the handler;
//   HWERR_MODE 3  mode 0 with the timers off (HWERR_TIMEOUT 0) and the commit watchdog
//                 programmed (WDT_TIMEOUT): the load never completes, the watchdog's fatal
//                 fault requests the safe state, and the test ends at the grant
//                 (+safe_state_end); the program must not get past the load.
//
// Injection: software cannot see which physical register fa0 uses, so the program arms one
// FP physical register P (msafeinjf, BIT0 = 5) and writes fa0 again and again (each write takes
// a new physical register from the free list) until FIRED reads 1 or WRITES_PER_REG writes
// have gone by, then tries the next P. Each write of fa0 depends on the CSR read (or the arm)
// before it, so it is made after the arm and after the FIRED read that precedes it: when
// FIRED reads 1, the last write of fa0 took the injection and fa0 is physical register P,
// with one data bit flipped. Nothing reads fa0 until the reader below.
//
// The sequence: csrr (at the ROB head) starts a chain of two divisions by 1 (a5, then a6, about
// 70 cycles); `ld s3, 0(a4)` is the head load; `fsd fa0, 0(a6)` (a memory-queue micro-op, whose
// completion carries no hardware-error cause) waits for the chain's a6 and reads fa0 from the
// array while the load is the head and its response is outstanding: the parity error's event
// has trap set and the safety unit requests the exception at the ROB head (mtval = P). By
// "Register files", mepc is the oldest instruction not yet retired, never younger than the
// reader, so the store of the corrupt word is never performed; the record (source 9, address
// P, severity uncorrected) and fault_uncorrected_o follow within 16 cycles of the detection
// (elm_tb_fault_latency checks every event; +fault_latency_blocked requires one with the
// device load waiting at the head). The testbench measures the cycles from the detection to
// the trap decision (+hw_exc_bound: against the requirement's 16 cycles).
//
// The handler (cause 19) checks mepc (mode 2: the load; modes 0 and 1: the first division, the
// second or the reader) and that the state is precise there (s3, a5 and a6 written by the
// instructions older than mepc only), mtval = P, that it is the first hardware-error
// exception, that no request is left pending, and an uncorrected record of source 9 with
// address P; it writes
// fa0 again (the corrupt register traps at every read until it is written) and returns to
// mepc, so the interrupted sequence runs to its end. Cause 5 (mode 0 only, before the
// hardware-error exception): mepc the load, mtval the device address, the register-file
// request ended by the trap's flush (its reader is squashed and reads fa0 again); it returns
// past the load. At the end: one hardware-error exception, mode 0 one access fault and a bus
// timeout record with the device address; the load's destination holds the device word
// (mode 1), the line's zero (mode 2) or its old value (mode 0); the scratch word holds the value
// the handler wrote into fa0 (the reader stored it when it ran again), not the corrupt one.
// A failed check prints its exit code, mcause, mepc (as an offset from the head load), mtval
// and P on the console; a wrong mepc of the hardware-error exception from the head load to 255
// bytes past it exits with 0x100 + that offset (0x110: the instruction after the reader).
// Spike has no model of the custom CSRs: the program is self-checking, runs with the Spike
// comparison off, and ends at once on Spike (marchid nonzero).
#include "elm_test.h"

#include "elm_safety_csr.h"
  .equ WDT_TIMEOUT, 256            // reference cycles without a retirement (mode 3)

  .equ INJ_ARM_BIT5, 0x00050001    // BIT0 = 5 (a data bit), ARM
  .equ NUM_CAND, 128               // FP physical registers tried (the larger file)
  .equ WRITES_PER_REG, 100         // fa0 writes per candidate (a free-list turn and more)
  .equ DEV_WORD, 0x40000800        // device word in the HTIF page, past the report slots
  .equ MISS_LINE, 0x80100000       // cacheable line above the image, never read before
  .equ DEV_VALUE, 0x0123456789abcdef
  .equ OLD_VALUE, 0x5555aaaa5555aaaa
  .equ MARK_VALUE, 0x6d61726b      // the head load's destination before the sequence
  .equ FA0_CLEAN, 0x4008000000000000  // 3.0, the value every write of fa0 makes
  .equ FA0_FIXED, 0x4010000000000000  // 4.0, written by the handler

  // State in memory (the handler trusts no register of the interrupted sequence).
  .equ ST_CAND, 0                  // P, the armed physical register
  .equ ST_HW, 8                    // hardware-error exceptions taken
  .equ ST_ACC, 16                  // load access faults taken
  .equ ST_HW_EPC, 24               // mepc of the hardware-error exception

#if HWERR_MODE == 2
#define HEAD_ADDR MISS_LINE
#else
#define HEAD_ADDR DEV_WORD
#endif

  TEST_BEGIN
  csrr t0, marchid
  bnez t0, on_reference_model
  li t0, 0x7ff                     // free every record and clear the flags
  csrw MSAFECLR, t0
  li t0, HWERR_TIMEOUT
  csrw MSAFEBTO, t0
  csrr t1, MSAFEBTO
  bne t0, t1, fail_bto
#if HWERR_MODE == 3
  li t0, WDT_TIMEOUT
  csrw MSAFEWDT, t0
  csrr t1, MSAFEWDT
  bne t0, t1, fail_bto
#endif
  la t0, hw_handler
  csrw mtvec, t0
  li t0, 0x2000                    // mstatus.FS = Initial
  csrs mstatus, t0
  la s7, state
  li a4, HEAD_ADDR
#if HWERR_MODE != 2
  li t0, DEV_VALUE                 // the device word the late read returns
  sd t0, 0(a4)
#endif
  la a3, scratch
  li t0, OLD_VALUE
  sd t0, 0(a3)
  fence rw, rw

  // ---- Injection: find a candidate P that fa0 takes while it is armed -----------------------
  li s4, 0                         // candidate index
next_cand:
  li t0, NUM_CAND
  bgeu s4, t0, fail_no_fire
  addi s5, s4, 32                  // P = 32, 33, ..., 127, 0, ..., 31 (free registers first)
  andi s5, s5, NUM_CAND - 1
  sd s5, ST_CAND(s7)
  addi s4, s4, 1
  li s6, WRITES_PER_REG
  slli t1, s5, 8
  li t0, INJ_ARM_BIT5
  or t1, t1, t0
  csrrw t0, MSAFEINJF, t1          // arm; fa0's first write depends on this result
write_fa0:
  andi t0, t0, 0
  addi t0, t0, 3
  fcvt.d.l fa0, t0                 // 3.0 into a new physical register
  csrr t0, MSAFEINJF               // at the ROB head: that write is done
  andi t1, t0, 4
  bnez t1, fired
  addi s6, s6, -1
  bnez s6, write_fa0
  csrw MSAFEINJF, zero             // P not reached: disarm, next candidate
  j next_cand

  // ---- The head load, the chain and the reader ----------------------------------------------
fired:
  li t4, 1
  li s3, MARK_VALUE
  li a5, 0
  li a6, 0
  .align 3
  .option push
  .option norvc                    // 4-byte instructions: the handler's skip and offsets
seq_begin:
  csrr t2, mhartid                 // at the ROB head: the chain starts as the load becomes it
  andi t2, t2, 0
  add t2, t2, a3
seq_load:
  ld s3, 0(a4)                     // the head access
seq_div1:
  divu a5, t2, t4
seq_div2:
  divu a6, a5, t4
seq_reader:
  fsd fa0, 0(a6)                   // reads the corrupt fa0 while the load waits at the head
seq_end:
  nop
  .option pop

  // ---- Outcome -------------------------------------------------------------------------------
#if HWERR_MODE == 3
  j fail_completed                 // the head load completed without its response
#endif
  la s7, state
  ld t0, ST_HW(s7)
  li t1, 1
  bne t0, t1, fail_hw_count
  ld t0, ST_ACC(s7)
#if HWERR_MODE == 0
  li t1, 1
#else
  li t1, 0
#endif
  bne t0, t1, fail_acc_count
#if HWERR_MODE == 0
  li t1, MARK_VALUE                // the faulting load wrote nothing
#elif HWERR_MODE == 1
  li t1, DEV_VALUE
#else
  li t1, 0                         // memory above the image reads zero
#endif
  bne s3, t1, fail_load_value
  la a3, scratch
  ld t0, 0(a3)
  li t1, FA0_FIXED
  bne t0, t1, fail_scratch
#if HWERR_MODE == 0
  li s4, 16                        // a bus timeout record with the device word's address
  li s5, DEV_WORD
  jal ra, find_record
  beqz a0, fail_bus_record
#endif
  la a0, msg_ok
  call elm_puts
  ld a0, ST_CAND(s7)
  call elm_puthex
  la a0, msg_epc
  call elm_puts
  ld a0, ST_HW_EPC(s7)
  la t0, seq_load
  sub a0, a0, t0
  call elm_puthex
  la a0, msg_end
  call elm_puts
  TEST_PASS

on_reference_model:
  TEST_PASS

  // ---- Trap handler ----------------------------------------------------------------------------
  // Uses s4-s11, t5, t6, a0 and ra only: the interrupted sequence keeps its registers.
  .align 2
hw_handler:
  csrr s8, mcause
  csrr s9, mepc
  csrr s10, mtval
  la s7, state
  la t5, hw_handler
  beq s9, t5, fail_nested          // a trap before the handler's first instruction retired
  li t5, 19
  beq s8, t5, hw_trap
  li t5, 5
  beq s8, t5, acc_trap
  li a0, 40                        // another cause
  j trap_fail

hw_trap:
  ld t5, ST_HW(s7)
  addi t5, t5, 1
  sd t5, ST_HW(s7)
  sd s9, ST_HW_EPC(s7)
  li t6, 1
  li a0, 41                        // a second hardware-error exception
  bne t5, t6, trap_fail
  // mepc: the oldest instruction not retired, and the state precise there: the destination
  // of each instruction older than mepc written, of none younger.
#if HWERR_MODE == 2
  la t5, seq_load                  // the waiting cacheable load is interruptible
  bne s9, t5, bad_epc
  li t5, MARK_VALUE
  li a0, 46
  bne s3, t5, trap_fail
  li a0, 47
  bnez a5, trap_fail
  bnez a6, trap_fail
#else
#if HWERR_MODE == 0 || HWERR_MODE == 3
  li t5, MARK_VALUE                // the device load (retired or skipped) older than mepc
#else
  li t5, DEV_VALUE
#endif
  li a0, 46
  bne s3, t5, trap_fail
  la t5, seq_div1                  // after the device load, never younger than the reader
  beq s9, t5, 5f
  la t5, seq_div2
  beq s9, t5, 6f
  la t5, seq_reader
  beq s9, t5, 7f
  j bad_epc
5:
  li a0, 47                        // at the first division: neither division retired
  bnez a5, trap_fail
  bnez a6, trap_fail
  j 8f
6:
  li a0, 48                        // at the second: the first retired
  bne a5, a3, trap_fail
  bnez a6, trap_fail
  j 8f
7:
  li a0, 49                        // at the reader: both retired
  bne a5, a3, trap_fail
  bne a6, a3, trap_fail
8:
#endif
  ld t5, ST_CAND(s7)
  li a0, 43                        // mtval: the physical register
  bne s10, t5, trap_fail
  csrr t5, MSAFESTAT
  srli t5, t5, 11
  andi t5, t5, 1
  li a0, 44                        // the request ends at the trap
  bnez t5, trap_fail
  li s4, 9                         // an uncorrected record of the FP file with address P
  ld s5, ST_CAND(s7)
  jal ra, find_record
  li t5, 2
  beq a0, t5, 1f
  li a0, 45
  j trap_fail
1:
  li t5, FA0_FIXED                 // fa0 written again: its next read is clean
  fmv.d.x fa0, t5
  mret

acc_trap:
#if HWERR_MODE == 0
  ld t5, ST_HW(s7)
  li a0, 50                        // the access fault comes first
  bnez t5, trap_fail
  ld t5, ST_ACC(s7)
  addi t5, t5, 1
  sd t5, ST_ACC(s7)
  li t6, 1
  li a0, 51
  bne t5, t6, trap_fail
  la t5, seq_load
  li a0, 52                        // mepc: the device load
  bne s9, t5, trap_fail
  li t5, DEV_WORD
  li a0, 53                        // mtval: its address
  bne s10, t5, trap_fail
  li t5, MARK_VALUE
  li a0, 56                        // precise: nothing of the load or younger retired
  bne s3, t5, trap_fail
  bnez a5, trap_fail
  bnez a6, trap_fail
  csrr t5, MSAFESTAT
  srli t5, t5, 11
  andi t5, t5, 1
  li a0, 54                        // the register read's request ended at the trap's flush
  bnez t5, trap_fail
  addi s9, s9, 4
  csrw mepc, s9
  mret
#else
  li a0, 55                        // no access fault in this mode
  j trap_fail
#endif

fail_nested:
  li a0, 39
  j trap_fail

  // Wrong mepc: exit code 0x100 + (mepc - seq_load) for an mepc from the head load to 255
  // bytes past it (the offset names the instruction), else 42.
bad_epc:
  la t5, seq_load
  sub a0, s9, t5
  li t5, 0x100
  bgeu a0, t5, 1f
  addi a0, a0, 0x100
  j trap_fail
1:
  li a0, 42
  j trap_fail

  // A record of source s4 and address s5: a0 = its severity, or 0 if none. Uses t5, t6, s6.
find_record:
  li s6, 7
3:
  csrw MSAFESEL, s6
  csrr t5, MSAFEINFO
  andi t6, t5, 1
  beqz t6, 4f
  srli t6, t5, 8
  andi t6, t6, 0x1f
  bne t6, s4, 4f
  csrr t6, MSAFEADDR
  bne t6, s5, 4f
  srli t6, t5, 32
  beqz t6, 4f                      // count at least one
  srli a0, t5, 2
  andi a0, a0, 3
  ret
4:
  addi s6, s6, -1
  bgez s6, 3b
  li a0, 0
  ret

fail_bto:
  TEST_FAIL 10
fail_no_fire:
  TEST_FAIL 11                     // no candidate fired within NUM_CAND tries
fail_hw_count:
  TEST_FAIL 12
fail_acc_count:
  TEST_FAIL 13
fail_load_value:
  TEST_FAIL 14
fail_scratch:
  TEST_FAIL 15                     // the reader stored the corrupt word, or did not run again
fail_bus_record:
  TEST_FAIL 16
fail_completed:
  TEST_FAIL 17

  // A failed check in the handler: exit code, mcause, mepc - seq_load, mtval and P on the
  // console, then the exit.
trap_fail:
  mv s11, a0
  la a0, msg_fail
  call elm_puts
  mv a0, s11
  call elm_puthex
  la a0, msg_cause
  call elm_puts
  mv a0, s8
  call elm_puthex
  la a0, msg_epc
  call elm_puts
  la t5, seq_load
  sub a0, s9, t5
  call elm_puthex
  la a0, msg_tval
  call elm_puts
  mv a0, s10
  call elm_puthex
  la a0, msg_cand
  call elm_puts
  la s7, state
  ld a0, ST_CAND(s7)
  call elm_puthex
  la a0, msg_end
  call elm_puts
  mv a0, s11
  j elm_exit

  .section .rodata
msg_ok:
  .asciz "safety_hwerr_head: P 0x"
msg_fail:
  .asciz "safety_hwerr_head: check 0x"
msg_cause:
  .asciz ", mcause 0x"
msg_epc:
  .asciz ", mepc - head load 0x"
msg_tval:
  .asciz ", mtval 0x"
msg_cand:
  .asciz ", P 0x"
msg_end:
  .asciz "\n"

  .data
  .align 6
state:
  .zero 64
scratch:                           // a line of its own, cached and dirty before the sequence
  .zero 64
