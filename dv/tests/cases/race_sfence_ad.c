// Race of the requirements: SFENCE.VMA during an A/D update. Hardware A/D update is on
// (menvcfg.ADUE, Svadu; Spike runs with _svadu). Each round the S-mode kernel clears the A bit
// of four data pages and fences, then stores into lines that miss (so the next SFENCE.VMA waits
// for the store queue to drain) and takes square roots (so that it reaches the ROB head later),
// then an SFENCE.VMA (all, by address, or by ASID in turn) and loads from the four pages. The
// loads' addresses wait for a chain of multiplies whose length changes every round, so their
// walks, each of which sets A by a compare-and-set, start at a different distance from the
// fence's retirement in every round.
// A walk marked stale by the fence keeps its compare-and-set and fills nothing; the loads
// that the fence's flush squashed walk again. Every load must return the page's value, the
// page tables must end as the reference simulator's (A set, D clear on the data pages), and
// Spike checks each retired instruction. The testbench counts SFENCE.VMA performed while a
// walker's compare-and-set was in flight (+race=sfence_ad fails the test when none was).
#define VM_POOL_PAGES 16
#include "elm_vm.h"

#define VA_DATA 0x100000000ull  // four S-mode data pages (R, W), A and D clear at first
#define NPAGES 4
#define ROUNDS 160
#define ASID 5
#define MENVCFG_ADUE (1ull << 61)
#define DRAIN_BYTES (64 * 1024)  // store target: twice the Application D-cache

VM_S_HOOK_FIXUP

static volatile uint64_t hw_update;
static uint64_t *root;
static uint64_t *frame[NPAGES];
static uint64_t *leaf[NPAGES];
static uint8_t drain_buf[DRAIN_BYTES] __attribute__((aligned(64)));

// A load of va whose address waits for n dependent multiplies (n from 0 to 15).
static uint64_t late_load(uint64_t va, unsigned n)
{
  uint64_t v;
  uint64_t t = 3;
  __asm__ volatile(
      "  li t0, 15\n"
      "  sub t0, t0, %3\n"
      "  slli t0, t0, 2\n"
      "  la t1, 1f\n"
      "  add t1, t1, t0\n"
      "  jr t1\n"
      "1:\n"
      ".option push\n.option norvc\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      ".option pop\n"
      "  andi %1, %1, 0\n"
      "  add %1, %1, %2\n"
      "  ld %0, 0(%1)\n"
      : "=&r"(v), "+&r"(t)
      : "r"(va), "r"((uint64_t)n)
      : "t0", "t1", "memory");
  return v;
}

// m dependent double-precision square roots (m from 0 to 7) whose result nothing uses: they
// hold the instructions behind them at the ROB head without filling the integer issue queue,
// which the fence and the loads' address chains need.
static void slow_roots(unsigned m)
{
  __asm__ volatile(
      "  fmv.d.x ft0, %1\n"
      "  li t0, 7\n"
      "  sub t0, t0, %0\n"
      "  slli t0, t0, 2\n"
      "  la t1, 1f\n"
      "  add t1, t1, t0\n"
      "  jr t1\n"
      "1:\n"
      ".option push\n.option norvc\n"
      "  fsqrt.d ft0, ft0\n fsqrt.d ft0, ft0\n fsqrt.d ft0, ft0\n fsqrt.d ft0, ft0\n"
      "  fsqrt.d ft0, ft0\n fsqrt.d ft0, ft0\n fsqrt.d ft0, ft0\n"
      ".option pop\n"
      :
      : "r"((uint64_t)m), "r"(0x4059000000000000ull)
      : "t0", "t1", "ft0", "memory");
}

static void s_main(void)
{
  vm_check(hw_update, 0x10);
  root = vm_alloc();
  vm_map_kernel(root);
  for (int i = 0; i < NPAGES; i++) {
    frame[i] = vm_alloc();
    frame[i][0] = 0xa5a5000000000000ull + (uint64_t)i;
    vm_map(root, VA_DATA + (uint64_t)i * PAGE_SIZE, (uint64_t)(uintptr_t)frame[i], 0,
           PTE_R | PTE_W);
    leaf[i] = vm_pte(root, VA_DATA + (uint64_t)i * PAGE_SIZE, 0);
  }
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  unsigned line = 0;
  for (unsigned r = 0; r < ROUNDS; r++) {
    for (int i = 0; i < NPAGES; i++) {
      *(volatile uint64_t *)leaf[i] &= ~PTE_A;
    }
    vm_sfence_all();
    // Stores that miss: the fence below retires once they are written.
    for (unsigned k = 0; k < (r & 3); k++) {
      ((volatile uint64_t *)drain_buf)[(line * 64 / 8) % (DRAIN_BYTES / 8)] = r;
      line += 37;
    }
    // Older square roots delay the fence's arrival at the ROB head by 0 to 7 of their latencies
    // (the loads behind it need about 100 cycles to reach their compare-and-set).
    slow_roots((r >> 2) & 7);
    switch (r % 3) {
      case 0: vm_sfence_all(); break;
      case 1: vm_sfence_va(VA_DATA + (r & (NPAGES - 1)) * PAGE_SIZE); break;
      default: vm_sfence_asid(ASID); break;
    }
    for (int i = 0; i < NPAGES; i++) {
      unsigned n = ((r >> 4) * 3 + (unsigned)i * 5) & 15;
      uint64_t v = late_load(VA_DATA + (uint64_t)i * PAGE_SIZE, n);
      vm_check(v == 0xa5a5000000000000ull + (uint64_t)i, 0x20 + (uint64_t)i);
    }
    for (int i = 0; i < NPAGES; i++) {
      uint64_t pte = *(volatile uint64_t *)leaf[i];
      vm_check((pte & PTE_A) && !(pte & PTE_D), 0x30 + (uint64_t)i);
    }
  }
  vm_s_exit(0);
}

int main(void)
{
  __asm__ volatile("csrs 0x30a, %0" ::"r"(MENVCFG_ADUE) : "memory");
  uint64_t envcfg;
  __asm__ volatile("csrr %0, 0x30a" : "=r"(envcfg)::"memory");
  hw_update = (envcfg & MENVCFG_ADUE) != 0;
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
