// A FENCE survives the misprediction of a younger branch: a micro-op is killed only by the
// misprediction of a branch older than it. Each round stores to a line not yet in the data
// cache, so that the FENCE after it waits in the LSU until the store has drained; an older
// branch whose operand comes from a chain of 0 to 15 dependent adds resolves (correctly
// predicted, never taken) in some cycle of the FENCE's way through the LSU's pipe, and frees
// its branch mask bit; four younger branches on random bits follow the FENCE, spaced so that
// they are renamed after that resolution and take the freed bit again, and about half of them
// mispredict while the FENCE still waits. Spike checks every retired instruction; a FENCE
// that one of them killed never completes and the testbench's retire watchdog fails the test.
#include "elm_lib.h"

#define ROUNDS 384
#define LINE_WORDS 8

static uint64_t buf[ROUNDS * LINE_WORDS] __attribute__((aligned(64)));

// One round with an older branch behind a chain of N adds; returns the sum of the younger
// branches' fall-through adds (3 + 5 per branch, and 7 when the branch's bit is 1).
#define ROUND(N)                                                                                \
  static uint64_t round_##N(uint64_t *p, uint64_t x)                                           \
  {                                                                                             \
    uint64_t t = 0;                                                                             \
    uint64_t u = 0;                                                                             \
    uint64_t a = 0;                                                                             \
    __asm__ volatile("  sd %[x], 0(%[p])\n"                                                    \
                     "  mv %[t], %[x]\n"                                                        \
                     "  .rept " #N "\n"                                                         \
                     "  addi %[t], %[t], 1\n"                                                   \
                     "  .endr\n"                                                                \
                     "  bltz %[t], 9f\n"                                                        \
                     "  fence rw, rw\n"                                                         \
                     "  andi %[u], %[x], 1\n"                                                   \
                     "  addi %[a], %[a], 3\n"                                                   \
                     "  addi %[a], %[a], 5\n"                                                   \
                     "  beqz %[u], 1f\n"                                                        \
                     "  addi %[a], %[a], 7\n"                                                   \
                     "1:\n"                                                                     \
                     "  srli %[u], %[x], 1\n"                                                   \
                     "  andi %[u], %[u], 1\n"                                                   \
                     "  addi %[a], %[a], 3\n"                                                   \
                     "  addi %[a], %[a], 5\n"                                                   \
                     "  beqz %[u], 2f\n"                                                        \
                     "  addi %[a], %[a], 7\n"                                                   \
                     "2:\n"                                                                     \
                     "  srli %[u], %[x], 2\n"                                                   \
                     "  andi %[u], %[u], 1\n"                                                   \
                     "  addi %[a], %[a], 3\n"                                                   \
                     "  addi %[a], %[a], 5\n"                                                   \
                     "  beqz %[u], 3f\n"                                                        \
                     "  addi %[a], %[a], 7\n"                                                   \
                     "3:\n"                                                                     \
                     "  srli %[u], %[x], 3\n"                                                   \
                     "  andi %[u], %[u], 1\n"                                                   \
                     "  addi %[a], %[a], 3\n"                                                   \
                     "  addi %[a], %[a], 5\n"                                                   \
                     "  beqz %[u], 9f\n"                                                        \
                     "  addi %[a], %[a], 7\n"                                                   \
                     "9:\n"                                                                     \
                     : [t] "+&r"(t), [u] "+&r"(u), [a] "+&r"(a)                                 \
                     : [p] "r"(p), [x] "r"(x)                                                   \
                     : "memory");                                                               \
    return a;                                                                                   \
  }

ROUND(0)
ROUND(1)
ROUND(2)
ROUND(3)
ROUND(4)
ROUND(5)
ROUND(6)
ROUND(7)
ROUND(8)
ROUND(9)
ROUND(10)
ROUND(11)
ROUND(12)
ROUND(13)
ROUND(14)
ROUND(15)

static uint64_t (*const rounds[16])(uint64_t *, uint64_t) = {
    round_0, round_1, round_2,  round_3,  round_4,  round_5,  round_6,  round_7,
    round_8, round_9, round_10, round_11, round_12, round_13, round_14, round_15};

int main(void)
{
  uint64_t s = 0x2545f4914f6cdd1dull;
  uint64_t sum = 0;
  uint64_t expect = 0;
  for (unsigned r = 0; r < ROUNDS; r++) {
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    uint64_t x = (s >> 8) & 0xffffffu;  // non-negative: the older branch is never taken
    sum += rounds[r & 15](&buf[r * LINE_WORDS], x);
    for (unsigned b = 0; b < 4; b++) {
      expect += 8 + (((x >> b) & 1) ? 7 : 0);
    }
  }
  elm_check(sum == expect, 2);
  for (unsigned r = 0; r < ROUNDS; r++) {
    uint64_t v = buf[r * LINE_WORDS];
    elm_check(v <= 0xffffffu, 3);
  }
  return 0;
}
