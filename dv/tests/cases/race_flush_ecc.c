// Race of the requirements: a mispredict flush in the cycle of an ECC replay. Each round evicts
// a line X from the D-cache (loads of sixteen lines of the same set), waits for every store to
// be written (FENCE), arms a one-shot double-bit injection into the D-cache data array (the
// safety unit's msafeinj CSR) and loads the first word of X: the refill's critical beat is
// written with two bits inverted, so the load's replays find a double-bit error, first in the
// refilling chunk and then in the clean line (the way is dropped and the line refetched from
// memory). Meanwhile a run of branches on random bytes, younger than the load, mispredicts
// again and again, so mispredict redirects fall in the cycles of those replays. The load must
// return X's value, the injection must have fired, and no exception may be taken. The
// custom CSRs have no reference model, so the program checks itself (compare=off; on Spike,
// marchid 5, it ends at once); the memory scoreboard checks every load. The testbench counts
// mispredict redirects in the cycle of a D-cache replay caused by an ECC error
// (+race=flush_ecc fails the test when none occurred).
#include "elm_lib.h"
#include "../../../sw/elm_safety_regs.h"

#define ROUNDS 256
#define SET_STRIDE 4096  // bytes between lines of one set (each way is a 4 KiB page)
#define WAYS_EVICT 16    // more than the ways of either configuration
#define PATTERN 4096

static uint64_t buf[(WAYS_EVICT + 2) * SET_STRIDE / 8] __attribute__((aligned(4096)));
static uint8_t pattern[PATTERN];

// Arm the injection (bits bit0 and bit1 of the next word written into the D-cache data
// array), then load *x and run 24 branches on pattern bytes p[0..23]; returns the load's
// value in the low half and the taken count in the high half (no store in between).
static uint64_t inject_and_load(volatile uint64_t *x, const uint8_t *p, uint64_t inj)
{
  uint64_t v;
  uint64_t taken = 0;
  uint64_t t;
  __asm__ volatile(
      "  fence rw, rw\n"
      "  csrw " ELM_SAFETY_STR(ELM_CSR_MSAFEINJ) ", %3\n"
      "  ld %0, 0(%4)\n"
      "  li t0, 24\n"
      "1:\n"
      "  lbu %2, 0(%5)\n"
      "  addi %5, %5, 1\n"
      "  andi %2, %2, 1\n"
      "  beqz %2, 2f\n"
      "  addi %1, %1, 1\n"
      "2:\n"
      "  addi t0, t0, -1\n"
      "  bnez t0, 1b\n"
      : "=&r"(v), "+&r"(taken), "=&r"(t)
      : "r"(inj), "r"(x), "r"(p)
      : "t0", "memory");
  return v + (taken << 48);
}

int main(void)
{
  uint64_t seed = 0xecc;
  uint64_t fired = 0;
  uint64_t marchid;
  // Spike (marchid 5) has no safety CSRs: the program ends at once there.
  __asm__ volatile("csrr %0, marchid" : "=r"(marchid));
  if (marchid != 0) return 0;
  for (unsigned i = 0; i < PATTERN; i++) {
    seed = seed * 6364136223846793005ull + 1442695040888963407ull;
    pattern[i] = (uint8_t)(seed >> 33);
  }
  for (unsigned k = 0; k < WAYS_EVICT + 2; k++) {
    for (unsigned l = 0; l < 64; l++) {
      buf[(k * SET_STRIDE + l * 64) / 8] = 0xecc00000000ull + (uint64_t)(k << 8) + l;
    }
  }
  for (unsigned r = 0; r < ROUNDS; r++) {
    unsigned l = r % 64;
    volatile uint64_t *x = &buf[(l * 64) / 8];
    uint64_t sum = 0;
    // Evict X: sixteen other lines of its set.
    for (unsigned k = 1; k <= WAYS_EVICT; k++) sum += buf[(k * SET_STRIDE + l * 64) / 8];
    elm_check(sum != 0, 1);
    unsigned b0 = r % 64;
    unsigned b1 = (r * 7 + 13) % 64;
    if (b1 == b0) b1 = (b0 + 1) % 64;
    uint64_t inj = ELM_MSAFEINJ_ARM | ELM_MSAFEINJ_DOUBLE |
                   ((uint64_t)ELM_SAFETY_SRC_DC_DATA << ELM_MSAFEINJ_ARRAY_SHIFT) |
                   ((uint64_t)b0 << ELM_MSAFEINJ_BIT0_SHIFT) |
                   ((uint64_t)b1 << ELM_MSAFEINJ_BIT1_SHIFT);
    uint64_t v = inject_and_load(x, &pattern[(r * 24) % (PATTERN - 24)], inj);
    elm_check((v & 0xffffffffffffull) == 0xecc00000000ull + l, 2);
    uint64_t st;
    __asm__ volatile("csrr %0, " ELM_SAFETY_STR(ELM_CSR_MSAFEINJ) : "=r"(st));
    if (st & ELM_MSAFEINJ_FIRED) fired++;
    // Disarm an injection that has not fired, so that no later write takes it.
    __asm__ volatile("csrw " ELM_SAFETY_STR(ELM_CSR_MSAFEINJ) ", zero" ::: "memory");
  }
  elm_check(fired * 2 >= ROUNDS, 3);
  return 0;
}
