// A failed refill that completes after the trap (doc/units/dcache.rst, "Protection and
// containment", poisoned line: the access retried after the trap refetches, one exception per
// failed refill). Machine mode. Each round loads a line not in the cache, in a page and set of
// its own; the AXI model answers the first refill of each line of AREA with an error on every
// beat, the first beat (the critical chunk) at once and the other three 2 to 8 cycles apart
// (+axi_refill_err, elm_tb_axi_slave), so the load's access fault is often taken before the
// refill's last beat; later reads of the line answer OKAY. The handler counts the trap, checks
// mcause 5 and mtval, and returns to the load, which must then refetch the line and complete.
// Per round the program counts its traps and the D-cache's refill requests (mhpmcounter3 on
// event 2): exactly one trap and two refills (the failed one and the refetch). Each round's
// address depends on the counter read before it, so no load starts early. Exit code 0 when
// every round has one trap and two refills; else 100 + the rounds with another number of
// traps, or 200 + the rounds with another number of refills when the traps are right. The AXI
// model fails the run when no trap came before a failed refill's last beat.
// compare=off: Spike's memory answers these loads, so its trace has no trap; on Spike (marchid
// 5, the simulator's registered architecture ID) the program requires no trap and no refill
// count instead.
#include "elm_test.h"

#define ROUNDS 48
#define AREA 0x80200000
#define STRIDE 4160  // one page and one line: a new page and set each round
#define MAX_TRAPS 8  // traps of one round before the program gives up
#define SPIKE_MARCHID 5

  TEST_BEGIN
  .option push
  .option norvc
  SET_MTVEC handler
  // the image ends below AREA
  la t0, _stack_top
  li t1, AREA
  bgeu t0, t1, 91f
  csrr t0, marchid
  li t1, SPIKE_MARCHID
  sub t0, t0, t1
  seqz s10, t0  // 1 on Spike
  li t0, 2
  csrw mhpmevent3, t0
  csrw mcountinhibit, x0
  li s11, 0  // traps in all (handler)
  li s1, 0  // round
  li s2, AREA  // line of the round
  li s4, 0  // rounds with another number of traps than one
  li s5, 0  // rounds with another number of refills than two
  li s6, STRIDE
1:
  csrr s7, mhpmcounter3  // refill requests before the round
  mv s8, s11  // traps before the round
  andi t0, s7, 0
  add s3, s2, t0  // the address waits for the counter read
load:
  ld a1, 0(s3)
  csrr s9, mhpmcounter3
  sub t1, s11, s8
  li t2, 1
  sub t2, t2, s10  // traps expected: one, none on Spike
  beq t1, t2, 2f
  addi s4, s4, 1
2:
  bnez s10, 3f
  sub t1, s9, s7
  li t2, 2
  beq t1, t2, 3f
  addi s5, s5, 1
3:
  bnez a1, 92f  // untouched memory reads zero
  add s2, s2, s6
  addi s1, s1, 1
  li t0, ROUNDS
  bltu s1, t0, 1b
  .option pop
  bnez s4, 4f
  bnez s5, 5f
  bnez s10, 6f
  CHECK s11, ROUNDS, 93
6:
  TEST_PASS
4:
  addi a0, s4, 100
  j elm_exit
5:
  addi a0, s5, 200
  j elm_exit
91:
  TEST_FAIL 91
92:
  TEST_FAIL 92
94:
  TEST_FAIL 94
95:
  TEST_FAIL 95
96:
  TEST_FAIL 96

  // Load access fault of the round's load: counted, then back to the load.
  .align 2
handler:
  csrr t5, mcause
  li t4, 5
  bne t5, t4, 94b
  csrr t5, mepc
  la t4, load
  bne t5, t4, 95b
  csrr t5, mtval
  bne t5, s3, 95b
  addi s11, s11, 1
  sub t5, s11, s8
  li t4, MAX_TRAPS
  bgtu t5, t4, 96b
  mret
