// elm_litmus.h: helpers of the litmus tests (litmus_*.c) of the core against the testbench's
// second coherent agent (elm_agent.h): outcome counts, their report, the verdict.
#ifndef ELM_LITMUS_H
#define ELM_LITMUS_H

#include "elm_agent.h"
#include "elm_lib.h"

// Iterations in which the other thread's access landed between the core's two accesses (or
// the equivalent racy interleaving of the pattern) that every run must show.
#define LITMUS_MIN_WINDOW 5

#define LITMUS_FENCE 1
#define LITMUS_AMO 2
#define LITMUS_LRSC 3

// The agent's log, written by AG_DUMP: count, then the entries.
#define LITMUS_LOG_MAX 4096

// Set to 1 by the agent when it loads the script (elm_tb_l2_agent).
elm_agent_line_t elm_agent_present ELM_AGENT_LINE = {0};

// Spike (marchid 5) has no second agent: the program ends there at once (the runner still runs
// it for its trace). On the core the agent must be there.
static inline void litmus_start(void)
{
  uint64_t marchid;
  __asm__ volatile("csrr %0, marchid" : "=r"(marchid));
  if (marchid == 5) {
    elm_puts("Spike: no second agent, nothing to run\n");
    elm_exit(0);
  }
  if (elm_agent_present.v != 1) {
    elm_puts("no second agent (+agent=1 missing)\n");
    elm_exit(9);
  }
}

static inline void litmus_count(const char *name, uint64_t n)
{
  elm_puts(name);
  elm_puts(" ");
  elm_puthex(n);
  elm_puts("\n");
}

// Small pseudo-random spin: the core's start time against the agent's.
static inline void litmus_spin(uint64_t *seed, unsigned mask)
{
  *seed = *seed * 6364136223846793005ull + 1442695040888963407ull;
  for (volatile unsigned i = (unsigned)(*seed >> 33) & mask; i != 0; i--) {
  }
}

// Wait until a word the agent writes reaches at least v.
static inline void litmus_wait_ge(const volatile uint64_t *p, uint64_t v)
{
  while (*p < v) {
  }
}

// Verdict: forbidden outcomes fail with code 3, too few racy iterations with code 4.
static inline void litmus_verdict(const char *test, uint64_t forbidden, uint64_t window)
{
  elm_puts(test);
  if (forbidden != 0) {
    elm_puts(": FORBIDDEN outcome observed (RVWMO)\n");
    elm_exit(3);
  }
  if (window < LITMUS_MIN_WINDOW) {
    elm_puts(": too few iterations in the racy window\n");
    elm_exit(4);
  }
  elm_puts(": no forbidden outcome\n");
}

#endif
