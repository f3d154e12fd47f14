// Use case 4, snoops on lines reserved by LR before the SC: LR.D / SC.D increment loops on
// four lines that the snoop model cleans and invalidates at random (+snoop_clean over the
// lines; Invalidate only on the code). Between the LR and its SC the program waits for a chain
// of three divides that depends on the LR's value, then loads another doubleword of the
// reserved line at an address that depends on the divides (so the load comes late in the
// window and refills the line if a snoop took it away). An invalidating snoop that reaches
// its ordering point while the reservation is held clears it and the SC fails; the loop tries
// again. The snoop model checks every SC outcome against the snoops it sent (a success after an
// invalidation inside the LR-SC window fails the test; with +sc_fail_cause=1 so does a failure
// without one: nothing else in this program can clear the reservation), and the testbench
// counts invalidations of a reserved line (+snoop_case=lr_resv). The co-simulation checks every
// instruction (an SC that failed on the core is failed in Spike too, so the loop runs the same
// on both; the separate reference trace, which cannot know the snoops, is not compared,
// +offline=0). Each counter ends at the number of increments made to it.
#include "elm_lib.h"

#define AREA ((volatile uint64_t *)0x80110000ul)
#define LINES 4
#define ROUNDS 240

// One atomic increment of *p by an LR/SC loop; returns the number of failed SCs.
static unsigned increment(volatile uint64_t *p, uint64_t div)
{
  uint64_t old;
  uint64_t tmp;
  uint64_t rc;
  uint64_t fails = 0;
  __asm__ volatile(
      "1: lr.d %0, (%4)\n"
      "   andi %1, %0, 0\n"
      "   addi %1, %1, 1000\n"
      "   divu %1, %1, %5\n"
      "   divu %1, %1, %5\n"
      "   divu %1, %1, %5\n"
      "   andi %2, %1, 0\n"
      "   add %2, %2, %4\n"
      "   ld %2, 8(%2)\n"
      "   add %1, %1, %2\n"
      "   andi %1, %1, 0\n"
      "   add %1, %1, %0\n"
      "   addi %1, %1, 1\n"
      "   sc.d %2, %1, (%4)\n"
      "   beqz %2, 2f\n"
      "   addi %3, %3, 1\n"
      "   j 1b\n"
      "2:\n"
      : "=&r"(old), "=&r"(tmp), "=&r"(rc), "+&r"(fails)
      : "r"(p), "r"(div)
      : "memory");
  return (unsigned)fails;
}

int main(void)
{
  unsigned fails = 0;
  for (unsigned l = 0; l < LINES; l++) {
    AREA[l * 8] = 0;
    AREA[l * 8 + 1] = 0x77;
  }
  for (unsigned r = 0; r < ROUNDS; r++) {
    fails += increment(&AREA[(r % LINES) * 8], 3 + (r & 3));
  }
  for (unsigned l = 0; l < LINES; l++) {
    elm_check(AREA[l * 8] == ROUNDS / LINES, 2);
    elm_check(AREA[l * 8 + 1] == 0x77, 3);
  }
  elm_check(fails < 100 * ROUNDS, 4);
  return 0;
}
