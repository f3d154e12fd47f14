// litmus_lb.h: load buffering (LB) between the core and the testbench's second coherent agent,
// in the variant LITMUS_VARIANT (elm_litmus.h); included by litmus_lb_*.c.
//
// Iteration k = 1..N: the core writes start = k, waits a random while, reads x and writes y = k,
// ordered by the variant (FENCE r,w; amoor.d.aq of x, which writes back what it read, and
// amoswap.d.rl of y; lr.d.aq of x and an LR/SC loop whose sc.d is .rl), records the value in
// a[k], and waits until x >= k. The agent polls start until it is >= k, waits a random while,
// reads y (logged) and writes x = k. At the end the agent writes its log into agent_log. Both
// threads are ordered read-then-write, so RVWMO forbids both reads seeing the other's write of
// the iteration (a[k] >= k and log[k] >= k); both missing it is the racy interleaving (each
// read before the other thread's write), which the run must show LITMUS_MIN_WINDOW times.
#include "elm_litmus.h"

#define N 200

elm_agent_line_t x ELM_AGENT_LINE = {0};
elm_agent_line_t dumped ELM_AGENT_LINE = {0};
struct {
  volatile uint64_t n;
  volatile uint64_t e[LITMUS_LOG_MAX];
} agent_log ELM_AGENT_LINE = {0};
// Written by the core only.
elm_agent_line_t y;
elm_agent_line_t start;
static uint64_t a[N + 1];

const elm_agent_cmd_t elm_agent_script[] = {
    /* 0 */ {AG_SET, 0, 1},
    /* 1 */ {AG_POLL_GE, &start.v, 0},
    /* 2 */ {AG_DELAY, 0, AG_RANGE(0, 24)},
    /* 3 */ {AG_READ, &y.v, 0},
    /* 4 */ {AG_WRITE, &x.v, 0},
    /* 5 */ {AG_INC, 0, 0},
    /* 6 */ {AG_LOOP, AG_AT(1), N + 1},
    /* 7 */ {AG_DUMP, &agent_log.n, 0},
    /* 8 */ {AG_SET, 0, 1},
    /* 9 */ {AG_WRITE, &dumped.v, 0},
    /* 10 */ {AG_END, 0, 0}};

// The read of x, then y = k.
static inline uint64_t read_write(const volatile uint64_t *px, volatile uint64_t *py, uint64_t k)
{
  uint64_t r;
#if LITMUS_VARIANT == LITMUS_FENCE
  __asm__ volatile("ld %0, 0(%1)\n fence r, w\n sd %3, 0(%2)\n"
                   : "=&r"(r)
                   : "r"(px), "r"(py), "r"(k)
                   : "memory");
#elif LITMUS_VARIANT == LITMUS_AMO
  __asm__ volatile("amoor.d.aq %0, x0, (%1)\n amoswap.d.rl x0, %3, (%2)\n"
                   : "=&r"(r)
                   : "r"(px), "r"(py), "r"(k)
                   : "memory");
#else
  uint64_t t;
  __asm__ volatile("   lr.d.aq %0, (%2)\n"
                   "1: lr.d %1, (%3)\n"
                   "   sc.d.rl %1, %4, (%3)\n"
                   "   bnez %1, 1b\n"
                   : "=&r"(r), "=&r"(t)
                   : "r"(px), "r"(py), "r"(k)
                   : "memory");
#endif
  return r;
}

int main(void)
{
  uint64_t seed = 4242;
  uint64_t cnt[2][2] = {{0, 0}, {0, 0}};  // [core saw x = k][agent saw y = k]
  litmus_start();
  for (uint64_t k = 1; k <= N; k++) {
    start.v = k;
    litmus_spin(&seed, 63);
    a[k] = read_write(&x.v, &y.v, k);
    litmus_wait_ge(&x.v, k);
  }
  litmus_wait_ge(&dumped.v, 1);
  elm_check(agent_log.n == N, 7);
  for (uint64_t k = 1; k <= N; k++) {
    uint64_t b = agent_log.e[k - 1];
    elm_check(a[k] + 1 >= k && a[k] <= k && b + 1 >= k && b <= k, 8);
    cnt[a[k] >= k][b >= k]++;
  }
  elm_puts("LB, core reads x then writes y, agent reads y then writes x\n");
  litmus_count("  core old, agent old (allowed, racy window)", cnt[0][0]);
  litmus_count("  core new, agent old (allowed)             ", cnt[1][0]);
  litmus_count("  core old, agent new (allowed)             ", cnt[0][1]);
  litmus_count("  core new, agent new (forbidden)           ", cnt[1][1]);
  litmus_verdict(LITMUS_NAME, cnt[1][1], cnt[0][0]);
  return 0;
}
