// litmus_sb.h: store buffering (SB) between the core and the testbench's second coherent agent,
// in the variant LITMUS_VARIANT (elm_litmus.h); included by litmus_sb_*.c.
//
// Iteration k = 1..N: the core writes start = k, waits a random while, writes x = k and reads
// y, ordered by the variant (FENCE rw,rw; amoswap.d.aqrl for the write; an LR/SC loop whose
// sc.d is .aqrl), records the value in a[k], and waits until y >= k. The agent polls start
// (Clean snoops) until it is >= k, waits a random while, writes y = k (CleanInvalidate, then the
// memory write), waits a random 0 to 80 cycles and reads x (Clean, then the memory), which it
// logs. Without that wait the agent's read followed its write by a few cycles, before the core's
// fenced write of x could land, and both threads seeing the other's write (the racy
// interleaving) came once in 200 iterations. At the end the agent
// writes its log into agent_log. Both threads are ordered write-then-read, so RVWMO forbids both
// reads missing the other's write of the iteration (a[k] < k and log[k] < k); both seeing it is
// the racy interleaving (each write landed before the other thread's read), which the run must
// show LITMUS_MIN_WINDOW times. The memory scoreboard checks every load of an agent-written
// word against the values it held in the load's window, and the final memory image.
#include "elm_litmus.h"

#define N 200

elm_agent_line_t y ELM_AGENT_LINE = {0};
elm_agent_line_t dumped ELM_AGENT_LINE = {0};
struct {
  volatile uint64_t n;
  volatile uint64_t e[LITMUS_LOG_MAX];
} agent_log ELM_AGENT_LINE = {0};
// Written by the core only.
elm_agent_line_t x;
elm_agent_line_t start;
static uint64_t a[N + 1];

const elm_agent_cmd_t elm_agent_script[] = {
    /* 0 */ {AG_SET, 0, 1},
    /* 1 */ {AG_POLL_GE, &start.v, 0},
    /* 2 */ {AG_DELAY, 0, AG_RANGE(0, 24)},
    /* 3 */ {AG_WRITE, &y.v, 0},
    /* 4 */ {AG_DELAY, 0, AG_RANGE(0, 80)},
    /* 5 */ {AG_READ, &x.v, 0},
    /* 6 */ {AG_INC, 0, 0},
    /* 7 */ {AG_LOOP, AG_AT(1), N + 1},
    /* 8 */ {AG_DUMP, &agent_log.n, 0},
    /* 9 */ {AG_SET, 0, 1},
    /* 10 */ {AG_WRITE, &dumped.v, 0},
    /* 11 */ {AG_END, 0, 0}};

// x = k, then the read of y.
static inline uint64_t write_read(volatile uint64_t *px, const volatile uint64_t *py, uint64_t k)
{
  uint64_t r;
#if LITMUS_VARIANT == LITMUS_FENCE
  __asm__ volatile("sd %3, 0(%1)\n fence rw, rw\n ld %0, 0(%2)\n"
                   : "=&r"(r)
                   : "r"(px), "r"(py), "r"(k)
                   : "memory");
#elif LITMUS_VARIANT == LITMUS_AMO
  __asm__ volatile("amoswap.d.aqrl x0, %3, (%1)\n ld %0, 0(%2)\n"
                   : "=&r"(r)
                   : "r"(px), "r"(py), "r"(k)
                   : "memory");
#else
  uint64_t t;
  __asm__ volatile("1: lr.d %1, (%2)\n"
                   "   sc.d.aqrl %1, %4, (%2)\n"
                   "   bnez %1, 1b\n"
                   "   ld %0, 0(%3)\n"
                   : "=&r"(r), "=&r"(t)
                   : "r"(px), "r"(py), "r"(k)
                   : "memory");
#endif
  return r;
}

int main(void)
{
  uint64_t seed = 777;
  uint64_t cnt[2][2] = {{0, 0}, {0, 0}};  // [core saw y = k][agent saw x = k]
  litmus_start();
  for (uint64_t k = 1; k <= N; k++) {
    start.v = k;
    litmus_spin(&seed, 63);
    a[k] = write_read(&x.v, &y.v, k);
    litmus_wait_ge(&y.v, k);
  }
  litmus_wait_ge(&dumped.v, 1);
  elm_check(agent_log.n == N, 7);
  for (uint64_t k = 1; k <= N; k++) {
    uint64_t b = agent_log.e[k - 1];
    elm_check(a[k] + 1 >= k && a[k] <= k && b + 1 >= k && b <= k + 1, 8);
    cnt[a[k] >= k][b >= k]++;
  }
  elm_puts("SB, core writes x then reads y, agent writes y then reads x\n");
  litmus_count("  core new, agent new (allowed, racy window)", cnt[1][1]);
  litmus_count("  core new, agent old (allowed)             ", cnt[1][0]);
  litmus_count("  core old, agent new (allowed)             ", cnt[0][1]);
  litmus_count("  core old, agent old (forbidden)           ", cnt[0][0]);
  litmus_verdict(LITMUS_NAME, cnt[0][0], cnt[1][1]);
  return 0;
}
