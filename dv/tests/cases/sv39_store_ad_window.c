// The store's A/D-update window under hardware A/D update (Svadu, menvcfg.ADUE = 1): a store
// to a page whose leaf has A = 1 and D = 0 needs the walker's compare-and-set that sets D, which
// is made only with the store at the ROB head. A younger load of the leaf PTE, in program order
// right behind the store, must return the PTE with D set (the update is an implicit write of the
// store, which precedes the load). Each round the kernel clears D of one leaf, fences that page
// and loads from it (the micro-TLB entry then has D = 0); in rounds 2 and 3 of every four it
// then evicts the page-table line from the D-cache (loads of 24 lines of its set), so that the
// store's walk waits for a refill of that line, which the PTE load may share. Then the store and
// the PTE load: in even rounds the load's address waits for 0 to 15 dependent multiplies (it
// reads the line before, during or after the walk), in odd rounds the store's address does and
// the load's is ready at once (the load may read the line during the walk while the store's own
// lookup comes after it). The leaves are mapped with A set, so no walk has an A update to make
// (a speculative A update, which the privileged specification allows and Spike does not model,
// would make a read of the PTE differ). With snoops (_snoop), the snoop model cleans and
// invalidates the first line of every page of the page pool (vm_pool): the root, pointer and
// leaf PTEs of the data pages and the data words. Checks: Spike (with _svadu) compares every
// retired instruction and load value; the program checks the PTE loaded after the store and the
// stored value; the memory scoreboard and the snoop model check every load and written-back byte.
#define VM_POOL_PAGES 10
#include "elm_vm.h"

#define VA_DATA 0x100000000ull  // four S-mode data pages (R, W), one page-table line
#define NPAGES 4
#define ROUNDS 256
#define ASID 6
#define MENVCFG_ADUE (1ull << 61)
// Physical address of vm_pool in this program's image: the snoop range of its top.list line.
#define POOL_PA 0x80004000ull
#define EVICT_PAGES 24  // more lines of one set than the D-cache has ways (8 or 2)

VM_S_HOOK_FIXUP

static volatile uint64_t hw_update;
static uint64_t *root;
static uint64_t *frame[NPAGES];
static uint64_t *leaf[NPAGES];
// Lines at page offset 0 share the set of the leaf PTEs (each way is a 4 KiB page): lines of
// memory above the image, never written (they read 0), through the kernel's identity mapping.
#define EVICT_BASE 0x80800000ull

static void evict_pte_line(void)
{
  uint64_t sum = 0;
  for (uint64_t k = 0; k < EVICT_PAGES; k++) {
    sum += *(volatile uint64_t *)(uintptr_t)(EVICT_BASE + k * PAGE_SIZE);
  }
  vm_check(sum == 0, 0x13);
}

// sd val to va, then a load of pte whose address waits for n dependent multiplies (0 to 15);
// returns the PTE value loaded.
static uint64_t store_then_pte(uint64_t va, uint64_t val, uint64_t *pte, unsigned n)
{
  uint64_t v;
  uint64_t t = 3;
  __asm__ volatile(
      "  li t0, 15\n"
      "  sub t0, t0, %4\n"
      "  slli t0, t0, 2\n"
      "  la t1, 1f\n"
      "  add t1, t1, t0\n"
      "  sd %3, 0(%2)\n"
      "  jr t1\n"
      "1:\n"
      ".option push\n.option norvc\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      "  mul %1, %1, %1\n mul %1, %1, %1\n mul %1, %1, %1\n"
      ".option pop\n"
      "  andi %1, %1, 0\n"
      "  add %1, %1, %5\n"
      "  ld %0, 0(%1)\n"
      : "=&r"(v), "+&r"(t)
      : "r"(va), "r"(val), "r"((uint64_t)n), "r"((uint64_t)(uintptr_t)pte)
      : "t0", "t1", "memory");
  return v;
}

// sd val to va whose address waits for n dependent multiplies (0 to 15), then a load of pte
// whose address is ready at once, so that it may read the PTE line before the store's walk
// has set D while the store's own lookup comes after the walk; returns the PTE value loaded.
static uint64_t late_store_then_pte(uint64_t va, uint64_t val, uint64_t *pte, unsigned n)
{
  uint64_t v;
  uint64_t t = 3;
  __asm__ volatile(
      "  li t0, 15\n"
      "  sub t0, t0, %4\n"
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
      "  sd %3, 0(%1)\n"
      "  ld %0, 0(%5)\n"
      : "=&r"(v), "+&r"(t)
      : "r"(va), "r"(val), "r"((uint64_t)n), "r"((uint64_t)(uintptr_t)pte)
      : "t0", "t1", "memory");
  return v;
}

static void s_main(void)
{
  vm_check(hw_update, 0x10);
  vm_check((uint64_t)(uintptr_t)vm_pool == POOL_PA, 0x11);
  root = vm_alloc();
  vm_map_kernel(root);
  for (int i = 0; i < NPAGES; i++) {
    frame[i] = vm_alloc();
    frame[i][1] = (uint64_t)i;
    vm_map(root, VA_DATA + (uint64_t)i * PAGE_SIZE, (uint64_t)(uintptr_t)frame[i], 0,
           PTE_R | PTE_W | PTE_A);
    leaf[i] = vm_pte(root, VA_DATA + (uint64_t)i * PAGE_SIZE, 0);
    vm_check(((uint64_t)(uintptr_t)leaf[i] & (PAGE_SIZE - 1)) < 64, 0x12);
  }
  CSRW(satp, VM_SATP(ASID, root));
  vm_sfence_all();
  for (unsigned r = 0; r < ROUNDS; r++) {
    unsigned i = r & (NPAGES - 1);
    uint64_t va = VA_DATA + (uint64_t)i * PAGE_SIZE;
    volatile uint64_t *pte = (volatile uint64_t *)leaf[i];
    *pte &= ~PTE_D;
    vm_sfence_va(va);
    // The load refills the micro-TLB with A = 1 and D = 0 (no update needed).
    vm_check(*(volatile uint64_t *)(uintptr_t)(va + 8) == (uint64_t)i, 0x20 + i);
    if (r & 2) {
      evict_pte_line();
    }
    unsigned n = (r * 7 + (r >> 4)) & 15;
    uint64_t val = 0x5d00000000000000ull + r;
    uint64_t v = (r & 1) ? late_store_then_pte(va, val, leaf[i], n)
                         : store_then_pte(va, val, leaf[i], n);
    vm_check((v & PTE_D) && (v & PTE_A), 0x30 + i);
    vm_check(*(volatile uint64_t *)(uintptr_t)va == val, 0x40 + i);
    vm_check((*pte & PTE_AD) == PTE_AD, 0x50 + i);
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
