// Load-load coherence on snoop invalidations (LSU document, "Load-load ordering on line
// invalidations"; RVWMO: two loads of one address in program order never see the coherence
// order go back). Each round is an older load of the shared word whose address waits for a
// load of a new line (a miss: its value is zeroed and added to the base), and a younger load
// of the same word that hits at once. The testbench's second coherent agent (+agent=1, the
// script below) writes the shared word again and again with a value counting up, taking the
// line from the core with an Invalidate each time; the snoop model also sends Clean and
// CleanInvalidate on the line at random (+snoop_clean). The younger load must never return an
// older value than the older one (checked here: exit code 2), and the memory scoreboard checks
// every value against the versions the word held in the load's window. +lsu_case=inv_load_dc1
// fails a run in which no invalidation of the line came with a load of it in DC1.
#include "elm_agent.h"
#include "elm_lib.h"

#define ROUNDS 600
#define MISS_BASE 0x81000000u  // lines the program reads once each (never written: 0)

// The shared word, alone in its page (a fixed address for the test's +snoop_clean range).
static elm_agent_line_t shared __attribute__((section(".data"), aligned(4096))) = {1, {0}};

// The agent's script: forever, after a random wait, shared.v = k (k counts up from 2).
const elm_agent_cmd_t elm_agent_script[] = {
    /* 0 */ {AG_SET, 0, 2},
    /* 1 */ {AG_DELAY, 0, AG_RANGE(5, 80)},
    /* 2 */ {AG_WRITE, &shared.v, 0},
    /* 3 */ {AG_INC, 0, 0},
    /* 4 */ {AG_LOOP, AG_AT(1), ~0ull},
    /* 5 */ {AG_END, 0, 0}};

int main(void)
{
  uint64_t back = 0;
  uint64_t newer = 0;
  elm_check((uintptr_t)&shared == 0x80001000u, 1);  // the test's +snoop_clean range
  for (unsigned r = 0; r < ROUNDS; r++) {
    uint64_t older;
    uint64_t younger;
    uint64_t t;
    const volatile uint64_t *miss =
        (const volatile uint64_t *)(uintptr_t)(MISS_BASE + 64u * r + 8u * (r & 7));
    __asm__ volatile(
        "  ld %2, 0(%3)\n"
        "  andi %2, %2, 0\n"
        "  add %2, %4, %2\n"
        "  ld %0, 0(%2)\n"
        "  ld %1, 0(%4)\n"
        : "=&r"(older), "=&r"(younger), "=&r"(t)
        : "r"(miss), "r"(&shared.v)
        : "memory");
    if (younger < older) back++;
    newer += younger > older;
    elm_check(younger >= older, 2);
  }
  elm_puts("rounds whose younger load read a newer value: ");
  elm_puthex(newer);
  elm_puts("\n");
  return back != 0 ? 3 : 0;
}
