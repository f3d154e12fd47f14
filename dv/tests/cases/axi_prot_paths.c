// AxPROT on every path of the AXI master (doc/units/biu.rst, "AxPROT"). Machine mode builds a
// Sv39 root table of two gigapages (the HTIF page's gigapage and the RAM's, both U, R, W, X,
// A, D), opens PMP region 0 to everything, and evicts the root table's line from the data
// cache (its dirty line goes out as a write-back, the conflicting lines come in as data
// refills). With MPRV = 1 and MPP = U it then loads a device word (the HTIF page, a device
// window of the testbench): the data translation walks the table, whose read misses the data
// cache (a walker read), and the device load carries the U privilege. A device load in machine
// mode (MPRV = 0) carries the M privilege. Instruction fetches give the I-cache refills. The
// testbench checks every AR and AW against the rule and, with +prot_paths, that it saw each
// path and device accesses from U and from M. The same accesses run on Spike.
#define VM_M_ONLY
#include "elm_vm.h"

#define DEV_WORD 0x40000100ull  // unused word of the HTIF page (device window)
#define WAY_BYTES 4096ull
#define EVICT_LINES 64

static uint64_t root[512] __attribute__((aligned(4096)));

static void evict(uint64_t addr)
{
  uint64_t sum = 0;
  for (uint64_t k = 1; k <= EVICT_LINES; k++) {
    sum += *(volatile uint64_t *)(uintptr_t)(addr + k * WAY_BYTES);
  }
  __asm__ volatile("" ::"r"(sum));
}

int main(void)
{
  uint64_t v;
  root[1] = ((0x40000000ull >> 12) << PTE_PPN_SHIFT) | PTE_V | PTE_RWX | PTE_U | PTE_AD;
  root[2] = ((0x80000000ull >> 12) << PTE_PPN_SHIFT) | PTE_V | PTE_RWX | PTE_U | PTE_AD;
  CSRW(pmpaddr0, -1ll);
  CSRW(pmpcfg0, 0x1f);
  evict((uint64_t)(uintptr_t)root);
  CSRW(satp, VM_SATP(0, root));
  __asm__ volatile("sfence.vma" ::: "memory");
  // Device load with the U privilege, translated (MPRV, MPP = U).
  CSRC(mstatus, MSTATUS_MPP);
  CSRS(mstatus, MSTATUS_MPRV);
  v = *(volatile uint64_t *)(uintptr_t)DEV_WORD;
  CSRC(mstatus, MSTATUS_MPRV);
  // Device load with the M privilege.
  v += *(volatile uint64_t *)(uintptr_t)DEV_WORD;
  CSRW(satp, 0);
  __asm__ volatile("sfence.vma" ::: "memory");
  elm_check(v == 0, 1);
  return 0;
}
