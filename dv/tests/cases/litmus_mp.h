// litmus_mp.h: message passing (MP) between the core and the testbench's second coherent agent,
// in the variant LITMUS_VARIANT (elm_litmus.h); included by litmus_mp_*.c.
//
// Phase 1, the agent writes and the core reads: once the core has set ready, for k = 1..N1 the
// agent writes data = k, then flag = k (two snoops and two writes, lines of their own), at
// random times; in phase 2, once the core has set ready2, it writes both words of one line in
// one snoop (pair = k, pair_flag = k). The core reads the flag, then the data, ordered by the variant (FENCE: ld; fence r,r; ld.
// AMO: amoor.d.aq of the flag, which writes back what it read. LR/SC: lr.d.aq of the flag),
// until it reads flag N1. RVWMO forbids data < flag (the agent's data write precedes its flag
// write, and the core's reads are ordered); data > flag means the agent's next data write
// landed between the core's two reads (the racy window, which the run must show
// LITMUS_MIN_WINDOW times).
// Phase 3, the core writes and the agent reads: for k = 1..N3 the core writes cdata = k, then
// cflag = k, ordered by the variant (FENCE w,w; amoswap.d.rl; an LR/SC.rl loop); the agent reads
// cflag, then cdata (Clean snoops and memory reads), logs both, until the core sets done; it
// then writes its log into agent_log. RVWMO forbids a logged pair with cdata < cflag; cdata >
// cflag is the racy window. The memory scoreboard checks every load of an agent-written word
// against the values it held in the load's window, and the final memory image.
#include "elm_litmus.h"

#define N1 150
#define N3 150
#define LOOP_MAX 2000000u

elm_agent_line_t data ELM_AGENT_LINE = {0};
elm_agent_line_t flag ELM_AGENT_LINE = {0};
// Phase 2: data and flag in one line, written by one snoop.
struct {
  volatile uint64_t data;
  volatile uint64_t flag;
  uint64_t pad[6];
} pair ELM_AGENT_LINE = {0};
elm_agent_line_t dumped ELM_AGENT_LINE = {0};
struct {
  volatile uint64_t n;
  volatile uint64_t e[LITMUS_LOG_MAX];
} agent_log ELM_AGENT_LINE = {0};
// Written by the core only.
elm_agent_line_t cdata;
elm_agent_line_t cflag;
elm_agent_line_t done;
elm_agent_line_t ready;
// Set once the core has read flag N1: phase 2 starts then (it would otherwise run while the core
// is still reading phase 1, and the core would see pair.flag N1 at its first read).
elm_agent_line_t ready2;

const elm_agent_cmd_t elm_agent_script[] = {
    /* 0 */ {AG_SET, 0, 1},
    /* 1 */ {AG_POLL_GE, &ready.v, 0},
    /* 2 */ {AG_DELAY, 0, AG_RANGE(5, 60)},
    /* 3 */ {AG_WRITE, &data.v, 0},
    /* 4 */ {AG_DELAY, 0, AG_RANGE(0, 6)},
    /* 5 */ {AG_WRITE, &flag.v, 0},
    /* 6 */ {AG_INC, 0, 0},
    /* 7 */ {AG_LOOP, AG_AT(2), N1 + 1},
    /* 8 */ {AG_SET, 0, 1},
    /* 9 */ {AG_POLL_GE, &ready2.v, 0},
    /* 10 */ {AG_DELAY, 0, AG_RANGE(5, 60)},
    /* 11 */ {AG_WRITE_PAIR, &pair.data, (uint64_t)(uintptr_t)&pair.flag},
    /* 12 */ {AG_INC, 0, 0},
    /* 13 */ {AG_LOOP, AG_AT(10), N1 + 1},
    /* 14 */ {AG_READ, &cflag.v, 0},
    /* 15 */ {AG_READ, &cdata.v, 0},
    /* 16 */ {AG_DELAY, 0, AG_RANGE(0, 8)},
    /* 17 */ {AG_UNTIL, &done.v, 14},
    /* 18 */ {AG_DUMP, &agent_log.n, 0},
    /* 19 */ {AG_SET, 0, 1},
    /* 20 */ {AG_WRITE, &dumped.v, 0},
    /* 21 */ {AG_END, 0, 0}};

// The ordered pair of reads: the flag, then the data.
static inline void read_pair(const volatile uint64_t *f, const volatile uint64_t *d, uint64_t *rf,
                             uint64_t *rd)
{
  uint64_t a;
  uint64_t b;
#if LITMUS_VARIANT == LITMUS_FENCE
  __asm__ volatile("ld %0, 0(%2)\n fence r, r\n ld %1, 0(%3)\n"
                   : "=&r"(a), "=&r"(b)
                   : "r"(f), "r"(d)
                   : "memory");
#elif LITMUS_VARIANT == LITMUS_AMO
  __asm__ volatile("amoor.d.aq %0, x0, (%2)\n ld %1, 0(%3)\n"
                   : "=&r"(a), "=&r"(b)
                   : "r"(f), "r"(d)
                   : "memory");
#else
  __asm__ volatile("lr.d.aq %0, (%2)\n ld %1, 0(%3)\n"
                   : "=&r"(a), "=&r"(b)
                   : "r"(f), "r"(d)
                   : "memory");
#endif
  *rf = a;
  *rd = b;
}

// The ordered pair of writes: the data, then the flag.
static inline void write_pair(volatile uint64_t *d, volatile uint64_t *f, uint64_t k)
{
#if LITMUS_VARIANT == LITMUS_FENCE
  __asm__ volatile("sd %2, 0(%0)\n fence w, w\n sd %2, 0(%1)\n" : : "r"(d), "r"(f), "r"(k)
                   : "memory");
#elif LITMUS_VARIANT == LITMUS_AMO
  __asm__ volatile("sd %2, 0(%0)\n amoswap.d.rl x0, %2, (%1)\n" : : "r"(d), "r"(f), "r"(k)
                   : "memory");
#else
  uint64_t t;
  __asm__ volatile("sd %3, 0(%1)\n"
                   "1: lr.d %0, (%2)\n"
                   "   sc.d.rl %0, %3, (%2)\n"
                   "   bnez %0, 1b\n"
                   : "=&r"(t)
                   : "r"(d), "r"(f), "r"(k)
                   : "memory");
#endif
}

// Reads until the flag reaches N1; counts the outcomes.
static void reader(const volatile uint64_t *f, const volatile uint64_t *d, const char *name,
                   uint64_t *forbidden, uint64_t *window)
{
  uint64_t same = 0;
  uint64_t newer = 0;
  uint64_t older = 0;
  uint64_t rf = 0;
  uint64_t rd = 0;
  unsigned n = 0;
  do {
    read_pair(f, d, &rf, &rd);
    elm_check(rf <= N1 && rd <= N1, 5);
    if (rd == rf) {
      same++;
    } else if (rd > rf) {
      newer++;
    } else {
      older++;
    }
    elm_check(++n < LOOP_MAX, 6);
  } while (rf < N1);
  elm_puts(name);
  elm_puts("\n");
  litmus_count("  data == flag (allowed)             ", same);
  litmus_count("  data >  flag (allowed, racy window)", newer);
  litmus_count("  data <  flag (forbidden)           ", older);
  *forbidden += older;
  *window += newer;
}

int main(void)
{
  uint64_t forbidden = 0;
  uint64_t window = 0;
  uint64_t seed = 12345;
  litmus_start();
  ready.v = 1;
  reader(&flag.v, &data.v, "MP, agent writes data then flag (two lines), core reads", &forbidden,
         &window);
  ready2.v = 1;
  reader(&pair.flag, &pair.data, "MP, agent writes data and flag (one line), core reads",
         &forbidden, &window);
  for (uint64_t k = 1; k <= N3; k++) {
    write_pair(&cdata.v, &cflag.v, k);
    litmus_spin(&seed, 31);
  }
  done.v = 1;
  litmus_wait_ge(&dumped.v, 1);
  {
    uint64_t same = 0;
    uint64_t newer = 0;
    uint64_t older = 0;
    uint64_t n = agent_log.n;
    elm_check(n >= 2 && n <= LITMUS_LOG_MAX && (n & 1) == 0, 7);
    for (uint64_t i = 0; i < n; i += 2) {
      uint64_t rf = agent_log.e[i];
      uint64_t rd = agent_log.e[i + 1];
      elm_check(rf <= N3 && rd <= N3, 8);
      if (rd == rf) {
        same++;
      } else if (rd > rf) {
        newer++;
      } else {
        older++;
      }
    }
    elm_puts("MP, core writes data then flag, agent reads flag then data\n");
    litmus_count("  data == flag (allowed)             ", same);
    litmus_count("  data >  flag (allowed, racy window)", newer);
    litmus_count("  data <  flag (forbidden)           ", older);
    forbidden += older;
    window += newer;
  }
  litmus_verdict(LITMUS_NAME, forbidden, window);
  return 0;
}
