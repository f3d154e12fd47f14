// Race of the requirements: a walk completing for a squashed load. Under Sv39 the S-mode kernel
// maps 32 pages (VA 0x1_4000_0000 upward) that no instruction on the program's path ever
// accesses: the only loads from them sit after a call, where the return stack predicts the
// callee's return, but the callee returns elsewhere (it rewrites ra from a chain of multiplies
// whose length changes every round). The loads on the predicted path miss the data micro-TLB
// and start walks; the return resolves as a misprediction, squashing them, before or after
// their walks end. A walk is never cancelled: it completes and fills the TLBs with a valid
// translation, which changes nothing architectural. Each round first drops the page's
// translation (SFENCE.VMA by address) so that the next squashed load walks again. Spike checks
// every retired instruction (the squashed loads are never on the trace). The testbench counts
// data-side walks of those pages that complete after a redirect or flush (+race=walk_squash
// with +race_walk_va=LO:HI fails the test when none did).
#define VM_POOL_PAGES 40
#include "elm_vm.h"

#define VA_WRONG 0x140000000ull  // pages only squashed loads touch
#define NPAGES 32
#define VA_DATA 0x100000000ull  // a data page the program does use
#define ROUNDS 256
#define ASID 9

VM_S_HOOK_FIXUP

static uint64_t *root;
static uint64_t *frame[NPAGES];

// Call whose return goes past the instructions after the call: those two loads of va run only
// on the predicted path. The callee's ra waits for n dependent multiplies (n from 0 to 15); its
// target is neither the call's return address nor the fall-through of the return.
static uint64_t squashed_loads(uint64_t va, unsigned n)
{
  uint64_t t = 5;
  uint64_t w = 0;
  __asm__ volatile(
      ".option push\n.option norvc\n"
      "  jal ra, 2f\n"
      "  ld %1, 0(%2)\n"
      "  ld %1, 64(%2)\n"
      "  j 3f\n"
      "2:\n"
      "  li t0, 15\n"
      "  sub t0, t0, %3\n"
      "  slli t0, t0, 2\n"
      "  la t1, 1f\n"
      "  add t1, t1, t0\n"
      "  jr t1\n"
      "1:\n"
      "  mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n"
      "  mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n"
      "  mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n"
      "  mul %0, %0, %0\n mul %0, %0, %0\n mul %0, %0, %0\n"
      "  andi %0, %0, 0\n"
      "  la ra, 3f\n"
      "  add ra, ra, %0\n"
      "  ret\n"
      "  j 3f\n"
      "  nop\n"
      "3:\n"
      ".option pop\n"
      : "+&r"(t), "+&r"(w)
      : "r"(va), "r"((uint64_t)n)
      : "ra", "t0", "t1", "memory");
  return w;
}

static void s_main(void)
{
  root = vm_alloc();
  vm_map_kernel(root);
  for (int i = 0; i < NPAGES; i++) {
    frame[i] = vm_alloc();
    vm_map(root, VA_WRONG + (uint64_t)i * PAGE_SIZE, (uint64_t)(uintptr_t)frame[i], 0,
           PTE_R | PTE_W | PTE_AD);
  }
  uint64_t *data = vm_alloc();
  data[0] = 77;
  vm_map(root, VA_DATA, (uint64_t)(uintptr_t)data, 0, PTE_R | PTE_W | PTE_AD);
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  uint64_t sum = 0;
  for (unsigned r = 0; r < ROUNDS; r++) {
    uint64_t va = VA_WRONG + (uint64_t)(r % NPAGES) * PAGE_SIZE;
    vm_sfence_va(va);
    // The loads of va never retire: w keeps its value.
    vm_check(squashed_loads(va, (r * 7) & 15) == 0, 0x10);
    sum += *(volatile uint64_t *)VA_DATA;
  }
  vm_check(sum == 77ull * ROUNDS, 0x11);
  vm_s_exit(0);
}

int main(void)
{
  vm_start_s(s_main, VM_MEDELEG_DEFAULT, VM_MIDELEG_DEFAULT);
}
